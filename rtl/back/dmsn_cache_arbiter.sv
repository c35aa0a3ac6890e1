// ============================================================================
// dmsn_cache_arbiter.sv : s0 arbitration and the s1 stage registers
// ============================================================================

module dmsn_cache_arbiter
  import dmsn_pkg::*;
  import dmsn_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done_q,

    // Lookups and invalidations
    input  logic    [1:0] tracker_cache_valid,
    input  lookup_t [1:0] tracker_cache_lookup,
    output logic          cache_tracker_ready,
    input  logic          command_cache_invalidate_valid,
    input  record_t       command_cache_invalidate_record,
    output logic          cache_command_invalidate_ready,

    // Replays
    input  logic       walking,
    input  logic       completion_valid,
    input  logic       replay_start,
    input  fill_slot_t replay_fill,
    input  lookup_t    replay_lookup,
    input  logic       replay_last,
    output logic       replay_take,

    // Fill entries, wait lists and the waiting pool
    input  logic        [WAIT_COUNT_BITS-1:0] wait_free,
    input  fill_count_t [       CHANNELS-1:0] fill_free,
    input  park_count_t [       CHANNELS-1:0] park_count,
    input  lookup_t     [       CHANNELS-1:0] park_head,
    output channel_t                          reentry_channel,
    output logic                              reentry_take,

    // Repairs
    input  logic    [REPAIR_COUNT_BITS-1:0] repair_count,
    input  logic                            repair_invalidated,
    input  logic                            repair_retry,
    input  lookup_t                         repair_lookup,
    output logic                            repair_valid,
    output logic                            repair_invalidate_take,
    output logic                            retry_take,

    // Scrub pointer's set for an idle tag stage
    input set_t scrub_load_set,

    // Stage s1
    output op_e              s1_op_q,
    output logic       [1:0] s1_valid_q,
    output logic             s1_command_q,
    output logic             s1_retry_q,
    output logic             s1_reentry_q,
    output lookup_t    [1:0] s1_lookup_q,
    output fill_slot_t       s1_fill_q,
    output logic             s1_first_q,
    output logic             s1_last_q,
    output channel_t   [1:0] lane_channel
);

  // Replays go first, then parity invalidations, command invalidations,
  // retried lookups, re-entries from the wait lists and new lookups
  logic                         replay_wants;
  logic     [         1:0]      lanes_new;
  logic     [         1:0]      lanes_s1;
  logic     [CHANNELS-1:0][1:0] lanes_s1_on;
  logic     [CHANNELS-1:0]      park_room_1;
  logic     [CHANNELS-1:0]      park_room_2;
  logic     [CHANNELS-1:0]      reentry_ready;
  logic                         reentry_turn_q;
  logic                         room_1;
  logic                         room_2;
  logic                         space_ok;
  logic                         retry_space_ok;
  logic                         lookup_take;
  logic                         invalidate_take;
  logic                         repair_wants;
  channel_t                     retry_channel;

  assign lanes_new = 2'(tracker_cache_valid[0]) + 2'(tracker_cache_valid[1]);
  assign lanes_s1  = (s1_op_q == OP_LOOKUP) ? 2'(s1_valid_q[0]) + 2'(s1_valid_q[1]) : 2'd0;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_channel[lane] = (CHANNELS > 1) ? channel_t'(s1_lookup_q[lane].record[0]) : '0;
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      lanes_s1_on[channel] = '0;
      for (int lane = 0; lane < 2; lane++) begin
        if (s1_op_q == OP_LOOKUP && s1_valid_q[lane] && lane_channel[lane] == channel_t'(channel)) begin
          lanes_s1_on[channel] = lanes_s1_on[channel] + 1'b1;
        end
      end
    end
  end

  // Every lane in s1 and every new lane may park on either channel, so each
  // wait list keeps room for all of them. Every lane may also join a fill,
  // so the waiting pool keeps an entry for each. The room for one and for
  // two new lanes is formed from registers alone.
  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      park_room_1[channel] = int'(park_count[channel]) + int'(lanes_s1_on[channel]) + 1
                          <= CHANNEL_WAITS;
      park_room_2[channel] = int'(park_count[channel]) + int'(lanes_s1_on[channel]) + 2
                          <= CHANNEL_WAITS;
    end
  end

  assign room_1 = (&park_room_1) && (wait_free > WAIT_COUNT_BITS'(lanes_s1));
  assign room_2 = (&park_room_2) && (wait_free > WAIT_COUNT_BITS'(lanes_s1) + 1'b1);
  assign space_ok = (lanes_new == 2'd2) ? room_2 : room_1;

  // A retried lookup never parks. It waits for a fill entry of its channel,
  // which no other lookup can take while a repair is queued.
  assign retry_channel = (CHANNELS > 1) ? channel_t'(repair_lookup.record[0]) : '0;
  assign retry_space_ok = (fill_free[retry_channel] > FILL_COUNT_BITS'(lanes_s1_on[retry_channel]))
                       && (wait_free > WAIT_COUNT_BITS'(lanes_s1));

  // The head of a wait list re-enters once its channel has a fill entry
  // that the re-entry or retry in s1 may not take, so it never parks again.
  // Other lookups park while the list holds anything. Both channels take
  // turns.
  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      reentry_ready[channel] = (park_count[channel] != '0)
                            && (fill_free[channel] > FILL_COUNT_BITS'((s1_reentry_q || s1_retry_q)
                                && lane_channel[0] == channel_t'(channel)));
    end
    if (CHANNELS > 1 && reentry_ready[CHANNELS-1] && (reentry_turn_q || !reentry_ready[0])) begin
      reentry_channel = channel_t'(CHANNELS - 1);
    end else begin
      reentry_channel = '0;
    end
  end

  // A queued repair holds back re-entries and new lookups, so that its retry
  // enters ahead of them and the queue stays within its depth.
  assign repair_valid = (repair_count != '0);
  assign repair_wants = repair_valid && !repair_invalidated;

  assign replay_wants = walking || completion_valid;
  assign cache_command_invalidate_ready = init_done_q && !replay_wants && !repair_wants;
  assign cache_tracker_ready = init_done_q && !replay_wants && !command_cache_invalidate_valid
                            && !repair_valid && (reentry_ready == '0) && space_ok;

  assign replay_take = init_done_q && replay_wants;
  assign repair_invalidate_take = init_done_q && !replay_wants && repair_wants;
  assign invalidate_take = command_cache_invalidate_valid && cache_command_invalidate_ready;
  assign retry_take = init_done_q && !replay_wants && !command_cache_invalidate_valid
                   && repair_invalidated && repair_retry && retry_space_ok;
  assign reentry_take = init_done_q && !replay_wants && !command_cache_invalidate_valid
                     && !repair_valid && (reentry_ready != '0)
                     && (wait_free > WAIT_COUNT_BITS'(lanes_s1));
  assign lookup_take = (tracker_cache_valid != 2'b00) && cache_tracker_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reentry_turn_q <= 1'b0;
    end else if (reentry_take) begin
      reentry_turn_q <= (reentry_channel == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_op_q      <= OP_NONE;
      s1_valid_q   <= '0;
      s1_command_q <= 1'b0;
      s1_retry_q   <= 1'b0;
      s1_reentry_q <= 1'b0;
    end else begin
      s1_command_q <= invalidate_take;
      s1_retry_q   <= retry_take;
      s1_reentry_q <= reentry_take;
      if (replay_take) begin
        s1_op_q <= OP_REPLAY;
        s1_valid_q <= 2'b01;
      end else if (repair_invalidate_take || invalidate_take) begin
        s1_op_q <= OP_INVALIDATE;
        s1_valid_q <= 2'b00;
      end else if (retry_take || reentry_take) begin
        s1_op_q <= OP_LOOKUP;
        s1_valid_q <= 2'b01;
      end else if (lookup_take) begin
        s1_op_q <= OP_LOOKUP;
        s1_valid_q <= tracker_cache_valid;
      end else begin
        s1_op_q <= OP_NONE;
        s1_valid_q <= 2'b00;
      end
    end
  end

  // The probe record of lane 0 is the lookup, the invalidated record or the
  // record of the fill being replayed. A queued repair carries its record in
  // the lookup it retries. An idle tag stage probes the scrub pointer's set,
  // so that the scrub reads its tag entry through the lane 0 multiplexers.
  always_ff @(posedge clk) begin
    if (replay_take) begin
      s1_lookup_q[0] <= replay_lookup;
      s1_fill_q      <= replay_fill;
      s1_first_q     <= replay_start;
      s1_last_q      <= replay_last;
    end else if (repair_invalidate_take || retry_take) begin
      s1_lookup_q[0] <= repair_lookup;
    end else if (invalidate_take) begin
      s1_lookup_q[0]        <= '0;
      s1_lookup_q[0].record <= command_cache_invalidate_record;
    end else if (reentry_take) begin
      s1_lookup_q[0] <= park_head[reentry_channel];
    end else if (lookup_take) begin
      s1_lookup_q <= tracker_cache_lookup;
    end else begin
      s1_lookup_q[0].record[SET_LOW+:SET_BITS] <= scrub_load_set;
    end
  end

endmodule
