// ============================================================================
// dmsn_cache_checker.sv : record cache handshakes and lookup conservation
// ============================================================================

module dmsn_cache_checker
  import dmsn_pkg::*;
#(
    parameter int WAITS   = 4 * FILLS,
    parameter int REPAIRS = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               cache_init_done,
    input logic         [1:0] tracker_cache_valid,
    input lookup_t      [1:0] tracker_cache_lookup,
    input logic               cache_tracker_ready,
    input record_lane_t [1:0] cache_compare_lane,
    input logic               command_cache_invalidate_valid,
    input record_t            command_cache_invalidate_record,
    input logic               cache_command_invalidate_ready,

    // Stage s1 and the lanes in flight
    input logic [1:0] lane_join,
    input logic [CHANNELS-1:0][$clog2(CHANNEL_WAITS+1)-1:0] park_count,
    input logic reentry_take,
    input logic s1_reentry_q,
    input logic s1_retry_q,
    input logic [WAITS-1:0] wait_valid,
    input logic [$clog2(WAITS)-1:0] lane_wait_0,
    input logic [1:0] s1_valid_q,
    input logic [1:0] s2_valid_q,
    input logic [CACHE_WAYS-1:0] way_hit_0,
    input logic [CACHE_WAYS-1:0] way_hit_1,
    input logic lookup_s1,
    input logic replay_s1,

    // Repairs
    input logic [$clog2(REPAIRS+1)-1:0] repair_count,
    input logic [1:0] repair_push,
    input logic [1:0] repair_push_retry,
    input logic retry_take
);

  localparam int FLIGHT_BITS = $clog2(WAITS + CHANNELS * CHANNEL_WAITS + REPAIRS + 8);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  logic [1:0] lane_hold;
  lookup_t [1:0] lookup_hold;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_hold[lane]   = tracker_cache_valid[lane];
      lookup_hold[lane] = tracker_cache_valid[lane] ? tracker_cache_lookup[lane] : '0;
    end
  end

  dmsn_handshake_checker #(
      .WIDTH(2 + 2 * $bits(lookup_t))
  ) u_lookup_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (|tracker_cache_valid),
      .ready  (cache_tracker_ready),
      .payload({lane_hold, lookup_hold})
  );

  dmsn_handshake_checker #(
      .WIDTH(RECORD_BITS)
  ) u_invalidate_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (command_cache_invalidate_valid),
      .ready  (cache_command_invalidate_ready),
      .payload(command_cache_invalidate_record)
  );

  ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cache_init_done |-> !cache_tracker_ready && !cache_command_invalidate_ready);

  // ==========================================================================
  // Output lanes
  // ==========================================================================

  lanes_one_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
    cache_compare_lane[0].valid && cache_compare_lane[1].valid
    |-> cache_compare_lane[0].lookup.tag == cache_compare_lane[1].lookup.tag
        && cache_compare_lane[0].lookup.end_pos == cache_compare_lane[1].lookup.end_pos);

  lane_one_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      cache_compare_lane[0].valid
  ) && !$isunknown(
      cache_compare_lane[1].valid
  ));

  // ==========================================================================
  // Re-entries and hits
  // ==========================================================================

  reentry_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    s1_reentry_q |-> lookup_s1 && s1_valid_q == 2'b01);

  reentry_behind_repairs :
  assert property (@(posedge clk) disable iff (!rst_n) reentry_take |-> repair_count == '0);

  one_way_per_record :
  assert property (@(posedge clk) disable iff (!rst_n) cache_init_done |-> $onehot0(
      way_hit_0
  ) && $onehot0(
      way_hit_1
  ));

  // ==========================================================================
  // Lookup conservation
  // ==========================================================================

  // Every accepted lane is waiting, parked, in the pipeline or on the output,
  // until it leaves on cache_compare_lane exactly once.
  logic [FLIGHT_BITS-1:0] flight_q;
  logic [FLIGHT_BITS-1:0] flight_held;
  logic [            1:0] accepted;
  logic [            1:0] leaving;
  logic [FLIGHT_BITS-1:0] retries_q;

  assign accepted = (|tracker_cache_valid && cache_tracker_ready)
                  ? 2'(tracker_cache_valid[0]) + 2'(tracker_cache_valid[1]) : 2'd0;
  assign leaving = 2'(cache_compare_lane[0].valid) + 2'(cache_compare_lane[1].valid);

  // A lookup dropped for a data parity failure waits in the repair queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q  <= '0;
      retries_q <= '0;
    end else begin
      flight_q <= flight_q + FLIGHT_BITS'(accepted) - FLIGHT_BITS'(leaving);
      retries_q <= retries_q + FLIGHT_BITS'(repair_push[0] && repair_push_retry[0])
                 + FLIGHT_BITS'(repair_push[1] && repair_push_retry[1]) - FLIGHT_BITS'(retry_take);
    end
  end

  always_comb begin
    flight_held = FLIGHT_BITS'(unsigned'($countones(wait_valid))) +
        FLIGHT_BITS'(unsigned'($countones(s2_valid_q))) + FLIGHT_BITS'(leaving) + retries_q;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      flight_held = flight_held + FLIGHT_BITS'(park_count[channel]);
    end
    if (lookup_s1) begin
      flight_held = flight_held + FLIGHT_BITS'(unsigned'($countones(s1_valid_q)));
    end
    if (replay_s1) begin
      flight_held = flight_held + 1'b1;
    end
  end

  lookups_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) flight_q == flight_held);

  // ==========================================================================
  // Reset cover
  // ==========================================================================

  // A retry is under way from the failing hit until the retried lookup's
  // wait entry is replayed. The cover takes no disable iff, because the
  // reset is the event, and the first clock edge always samples rst_n low.
  logic [WAITS-1:0] retry_wait_q;
  logic             retry_in_progress;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_wait_q <= '0;
    end else begin
      retry_wait_q <= retry_wait_q & wait_valid;
      if (s1_retry_q && lane_join[0]) begin
        retry_wait_q[lane_wait_0] <= 1'b1;
      end
    end
  end

  assign retry_in_progress = (retries_q != '0) || s1_retry_q || ((retry_wait_q & wait_valid) != '0);

  reset_during_retry :
  cover property (@(posedge clk) rst_n && retry_in_progress ##1 !rst_n);

endmodule

bind dmsn_cache dmsn_cache_checker #(
    .WAITS  (WAITS),
    .REPAIRS(REPAIRS)
) u_cache_checker (
    .clk                            (clk),
    .rst_n                          (rst_n),
    .cache_init_done                (cache_init_done),
    .tracker_cache_valid            (tracker_cache_valid),
    .tracker_cache_lookup           (tracker_cache_lookup),
    .cache_tracker_ready            (cache_tracker_ready),
    .cache_compare_lane             (cache_compare_lane),
    .command_cache_invalidate_valid (command_cache_invalidate_valid),
    .command_cache_invalidate_record(command_cache_invalidate_record),
    .cache_command_invalidate_ready (cache_command_invalidate_ready),
    .lane_join                      (lane_join),
    .park_count                     (park_count),
    .reentry_take                   (reentry_take),
    .s1_reentry_q                   (s1_reentry_q),
    .s1_retry_q                     (s1_retry_q),
    .wait_valid                     (wait_valid),
    .lane_wait_0                    (lane_wait[0]),
    .s1_valid_q                     (s1_valid_q),
    .s2_valid_q                     (s2_valid_q),
    .way_hit_0                      (way_hit[0]),
    .way_hit_1                      (way_hit[1]),
    .lookup_s1                      (s1_op_q == OP_LOOKUP),
    .replay_s1                      (replay_s1),
    .repair_count                   (repair_count),
    .repair_push                    (repair_push),
    .repair_push_retry              (repair_push_retry),
    .retry_take                     (retry_take)
);
