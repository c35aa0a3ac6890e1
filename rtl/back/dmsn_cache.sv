// ============================================================================
// dmsn_cache.sv : four-way record cache with per-channel miss tables
// ============================================================================

module dmsn_cache
  import dmsn_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic cache_init_done,

    // Lookups and results
    input  logic         [1:0] tracker_cache_valid,
    input  lookup_t      [1:0] tracker_cache_lookup,
    output logic               cache_tracker_ready,
    output record_lane_t [1:0] cache_compare_lane,

    // Invalidation
    input  logic    command_cache_invalidate_valid,
    input  record_t command_cache_invalidate_record,
    output logic    cache_command_invalidate_ready,
    output logic    cache_command_invalidate_done,

    // Fills, one request and one return port per channel
    output logic     [CHANNELS-1:0]                    cache_axi_valid,
    output fill_id_t [CHANNELS-1:0]                    cache_axi_id,
    output record_t  [CHANNELS-1:0]                    cache_axi_record,
    input  logic     [CHANNELS-1:0]                    axi_cache_ready,
    input  logic     [CHANNELS-1:0]                    axi_cache_valid,
    input  fill_id_t [CHANNELS-1:0]                    axi_cache_id,
    input  logic     [CHANNELS-1:0][AXI_DATA_BITS-1:0] axi_cache_data,
    input  logic     [CHANNELS-1:0]                    axi_cache_last,
    input  logic     [CHANNELS-1:0]                    axi_cache_error,

    // Parity
    input  logic           regs_cache_scrub_enable,
    output counter_steps_t cache_counts,
    output causes_t        cache_causes,
    output parity_event_t  cache_regs_parity_event,
    output cache_retired_t cache_regs_retired,

    // Rate match
    output logic cache_ingress_fill_pending
);

  localparam int SET_BITS = $clog2(CACHE_SETS);
  localparam int WAY_BITS = $clog2(CACHE_WAYS);
  localparam int LINE_TAG_BITS = RECORD_BITS - SET_BITS;
  localparam int CACHE_INDEX_BITS = $clog2(CACHE_RECORDS);
  localparam int KEPT_BEATS = RECORD_KEPT_BYTES * 8 / AXI_DATA_BITS;
  localparam int CHANNEL_BITS = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int FILL_SLOTS = CHANNELS * FILLS;
  localparam int FILL_SLOT_BITS = $clog2(FILL_SLOTS);
  // Two waiting entries a fill, but at most 32 beyond one a fill, so that
  // the large build's pool stays within the largest flop array synthesis
  // builds (160 entries of 49 bits)
  localparam int WAITS_WANTED = 2 * FILL_SLOTS;
  localparam int WAITS_FLOPS = FILL_SLOTS + 32;
  localparam int WAITS = (WAITS_WANTED < WAITS_FLOPS) ? WAITS_WANTED : WAITS_FLOPS;
  localparam int WAIT_BITS = $clog2(WAITS);
  localparam int WAIT_COUNT_BITS = $clog2(WAITS + 1);
  localparam int FILL_COUNT_BITS = $clog2(FILLS + 1);
  localparam int PARK_COUNT_BITS = $clog2(CHANNEL_WAITS + 1);
  localparam int DATA_BITS = $bits(record_data_t);
  localparam int DATA_WORDS = DATA_BITS / CACHE_PARITY_WORD_BITS;
  localparam int STORED_BITS = DATA_BITS + DATA_WORDS;
  localparam int REPAIRS = 8;
  localparam int REPAIR_COUNT_BITS = $clog2(REPAIRS + 1);

  if (FILL_SLOTS != (1 << FILL_SLOT_BITS) || FILL_SLOT_BITS != CHANNEL_BITS * (CHANNELS - 1) + FILL_BITS)
  begin : g_slot_check
    $error("fills per channel must be a power of two");
  end

  typedef logic [SET_BITS-1:0] set_t;
  typedef logic [WAY_BITS-1:0] way_t;
  typedef logic [LINE_TAG_BITS-1:0] line_tag_t;
  typedef logic [CHANNEL_BITS-1:0] channel_t;
  typedef logic [FILL_SLOT_BITS-1:0] fill_slot_t;
  typedef logic [WAIT_BITS-1:0] wait_t;
  typedef logic [FILL_COUNT_BITS-1:0] fill_count_t;
  typedef logic [PARK_COUNT_BITS-1:0] park_count_t;
  typedef logic [2:0] lru_t;
  typedef logic [DATA_WORDS-1:0] word_flags_t;

  typedef enum logic [1:0] {
    OP_NONE       = 2'd0,
    OP_LOOKUP     = 2'd1,
    OP_INVALIDATE = 2'd2,
    OP_REPLAY     = 2'd3
  } op_e;

  // ==========================================================================
  // Record placement
  // ==========================================================================

  // Two channels interleave records by bit 0, which the set index skips and
  // the tag keeps
  localparam int SET_LOW = (CHANNELS > 1) ? 1 : 0;

  function automatic fill_slot_t slot_of(input channel_t channel, input fill_id_t fill);
    return fill_slot_t'({channel, fill});
  endfunction

  // ==========================================================================
  // Tree pseudo-LRU
  // ==========================================================================

  // Bit 0 picks the half holding the victim, bits 1 and 2 the way in it
  function automatic lru_t lru_touch(input lru_t state, input way_t way);
    lru_t next;
    next = state;
    next[0] = !way[1];
    if (way[1]) begin
      next[2] = !way[0];
    end else begin
      next[1] = !way[0];
    end
    return next;
  endfunction

  function automatic way_t lru_victim(input lru_t state);
    return state[0] ? {1'b1, state[2]} : {1'b0, state[1]};
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  // Tags are flops without reset, cleared by the sweep after reset. The
  // parity bit makes every entry of tag, valid and parity XOR to zero.
  line_tag_t                     tag_q          [CACHE_SETS] [CACHE_WAYS];
  logic         [CACHE_WAYS-1:0] tag_valid_q    [CACHE_SETS];
  logic         [CACHE_WAYS-1:0] tag_parity_q   [CACHE_SETS];
  lru_t                          lru_q          [CACHE_SETS];

  logic                          sweep_active_q;
  set_t                          sweep_set_q;
  logic                          init_done_q;

  // Stage s1
  op_e                           s1_op_q;
  logic         [           1:0] s1_valid_q;
  logic                          s1_command_q;
  logic                          s1_retry_q;
  logic                          s1_reentry_q;
  lookup_t      [           1:0] s1_lookup_q;
  fill_slot_t                    s1_fill_q;
  logic                          s1_first_q;
  logic                          s1_last_q;

  // Stage s2
  logic         [           1:0] s2_valid_q;
  logic                          s2_replay_q;
  logic                          s2_error_q;
  logic                          s2_retry_q;
  logic                          s2_reentry_q;
  lookup_t      [           1:0] s2_lookup_q;
  way_t         [           1:0] s2_way_q;
  record_data_t                  s2_landing_q;

  // Output
  logic         [           1:0] lane_valid_q;
  lookup_t      [           1:0] lane_lookup_q;
  logic         [           1:0] lane_error_q;
  record_data_t [           1:0] lane_data_q;

  // ==========================================================================
  // Sweep after reset
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_set_q <= '0;
      init_done_q <= 1'b0;
    end else if (sweep_active_q) begin
      sweep_set_q <= sweep_set_q + 1'b1;
      if (sweep_set_q == set_t'(CACHE_SETS - 1)) begin
        sweep_active_q <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  assign cache_init_done = init_done_q;

  // ==========================================================================
  // s0: arbitration
  // ==========================================================================

  // Replays go first, then parity invalidations, command invalidations,
  // retried lookups, re-entries from the wait lists and new lookups
  logic                                     replay_wants;
  logic                                     completion_valid;
  fill_slot_t                               completion_fill;
  logic                                     walking;
  logic                                     replay_start;
  fill_slot_t                               replay_fill;
  wait_t                                    replay_entry;
  lookup_t                                  replay_lookup;
  logic                                     replay_last;
  logic        [                  1:0]      merge_start;
  channel_t                                 replay_channel;
  fill_id_t                                 replay_id;
  channel_t                                 s1_channel;
  fill_id_t                                 s1_id;

  logic        [                  1:0]      lanes_new;
  logic        [                  1:0]      lanes_s1;
  channel_t    [                  1:0]      lane_channel;
  logic        [         CHANNELS-1:0][1:0] lanes_s1_on;
  logic        [  WAIT_COUNT_BITS-1:0]      wait_free;
  fill_count_t [         CHANNELS-1:0]      fill_free;
  park_count_t [         CHANNELS-1:0]      park_count;
  lookup_t     [         CHANNELS-1:0]      park_head;
  logic        [         CHANNELS-1:0]      park_room_1;
  logic        [         CHANNELS-1:0]      park_room_2;
  logic        [         CHANNELS-1:0]      reentry_ready;
  logic                                     reentry_turn_q;
  channel_t                                 reentry_channel;
  logic                                     room_1;
  logic                                     room_2;
  logic                                     space_ok;
  logic                                     retry_space_ok;
  logic                                     lookup_take;
  logic                                     invalidate_take;
  logic                                     replay_take;
  logic                                     repair_invalidate_take;
  logic                                     retry_take;
  logic                                     reentry_take;

  logic                                     repair_valid;
  logic                                     repair_invalidated;
  logic                                     repair_retry;
  lookup_t                                  repair_lookup;
  logic        [REPAIR_COUNT_BITS-1:0]      repair_count;
  logic                                     repair_wants;
  channel_t                                 retry_channel;
  set_t                                     scrub_set;
  way_t                                     scrub_way;
  set_t                                     scrub_load_set;

  assign replay_wants = walking || completion_valid;
  assign replay_id = replay_fill[FILL_BITS-1:0];
  assign s1_id = s1_fill_q[FILL_BITS-1:0];

  if (CHANNELS > 1) begin : g_slot_channel
    assign replay_channel = replay_fill[FILL_SLOT_BITS-1:FILL_BITS];
    assign s1_channel = s1_fill_q[FILL_SLOT_BITS-1:FILL_BITS];
  end else begin : g_slot_one_channel
    assign replay_channel = '0;
    assign s1_channel = '0;
  end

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

  // ==========================================================================
  // s1: tag compare and tag parity
  // ==========================================================================

  logic      [1:0]                 lane_probe;
  set_t      [1:0]                 probe_set;
  line_tag_t [1:0]                 probe_tag;
  line_tag_t [1:0][CACHE_WAYS-1:0] set_tag;
  logic      [1:0][CACHE_WAYS-1:0] set_valid;
  logic      [1:0][CACHE_WAYS-1:0] set_parity;
  logic      [1:0][CACHE_WAYS-1:0] set_retired;
  logic      [1:0][CACHE_WAYS-1:0] way_sum;
  logic      [1:0][CACHE_WAYS-1:0] way_bad;
  logic      [1:0][CACHE_WAYS-1:0] way_dead;
  logic      [1:0][CACHE_WAYS-1:0] way_hit;
  logic      [1:0]                 hit;
  way_t      [1:0]                 hit_way;

  // Replays and invalidations probe on lane 0
  assign lane_probe = (s1_op_q == OP_LOOKUP) ? s1_valid_q : {1'b0, s1_op_q != OP_NONE};

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      probe_set[lane] = s1_lookup_q[lane].record[SET_LOW+:SET_BITS];
      if (CHANNELS > 1) begin
        probe_tag[lane] = {
          s1_lookup_q[lane].record[RECORD_BITS-1:SET_BITS+1], s1_lookup_q[lane].record[0]
        };
      end else begin
        probe_tag[lane] = s1_lookup_q[lane].record[RECORD_BITS-1:SET_BITS];
      end
    end
  end

  // The parity of every way is checked beside its compare. A failing way and
  // a retired way do not hit and are cleared in the tag store below.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      set_valid[lane] = tag_valid_q[probe_set[lane]];
      set_parity[lane] = tag_parity_q[probe_set[lane]];
      hit_way[lane] = '0;
      for (int way = 0; way < CACHE_WAYS; way++) begin
        set_tag[lane][way] = tag_q[probe_set[lane]][way];
        way_sum[lane][way] = ^set_tag[lane][way];
        way_bad[lane][way] = way_sum[lane][way] ^ set_valid[lane][way] ^ set_parity[lane][way];
        way_dead[lane][way] = way_bad[lane][way] || set_retired[lane][way];
        way_hit[lane][way] = set_valid[lane][way] && !way_dead[lane][way]
                          && (set_tag[lane][way] == probe_tag[lane]);
        if (way_hit[lane][way]) begin
          hit_way[lane] = way_t'(way);
        end
      end
      hit[lane] = |way_hit[lane];
    end
  end

  // ==========================================================================
  // s1: miss compare, allocation and parking
  // ==========================================================================

  logic       [         1:0]                       lane_lookup;
  logic       [         1:0]                       lane_miss;
  logic       [CHANNELS-1:0][      1:0][FILLS-1:0] channel_match;
  logic       [         1:0][FILLS-1:0]            lane_match;
  logic       [         1:0]                       lane_merge;
  fill_id_t   [         1:0]                       merge_fill;
  fill_id_t   [CHANNELS-1:0]                       first_free;
  fill_id_t   [CHANNELS-1:0]                       last_free;
  logic       [CHANNELS-1:0]                       park_busy;
  logic                                            same_channel;
  logic                                            lane1_follows;
  logic                                            lane1_free;
  logic       [         1:0]                       lane_alloc;
  logic       [         1:0]                       lane_park;
  logic       [         1:0]                       lane_join;
  fill_id_t   [         1:0]                       lane_fill;
  fill_slot_t [         1:0]                       lane_slot;
  wait_t      [         1:0]                       lane_wait;

  assign lane_lookup = (s1_op_q == OP_LOOKUP) ? s1_valid_q : 2'b00;
  assign lane_miss   = lane_lookup & ~hit;

  // Both channels compare every lane, and the lane's channel bit selects
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_match[lane] = channel_match[lane_channel[lane]][lane];
      merge_fill[lane] = '0;
      for (int fill = 0; fill < FILLS; fill++) begin
        if (lane_match[lane][fill]) begin
          merge_fill[lane] = fill_id_t'(fill);
        end
      end
      lane_merge[lane] = lane_miss[lane] && (lane_match[lane] != '0);
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      park_busy[channel] = (park_count[channel] != '0);
    end
  end

  // A miss without a fill to join allocates when its channel has a free
  // entry and nobody parked ahead of it. Re-entries and retries may always
  // allocate. Lane 1 joins lane 0's fill, or parks behind it, when both
  // miss on one record.
  assign same_channel = (lane_channel[0] == lane_channel[1]);
  assign lane1_follows = lane_miss[0] && lane_miss[1]
                      && (s1_lookup_q[0].record == s1_lookup_q[1].record);
  assign lane1_free = (same_channel && lane_alloc[0]) ? (fill_free[lane_channel[1]] > 1)
                                                      : (fill_free[lane_channel[1]] != '0);

  assign lane_alloc[0] = lane_miss[0] && !lane_merge[0] && (fill_free[lane_channel[0]] != '0)
                      && (s1_reentry_q || s1_retry_q || !park_busy[lane_channel[0]]);
  assign lane_park[0] = lane_miss[0] && !lane_merge[0] && !lane_alloc[0];
  assign lane_alloc[1] = lane_miss[1] && !lane_merge[1] && !lane1_follows && lane1_free
                      && !park_busy[lane_channel[1]] && !(lane_park[0] && same_channel);
  assign lane_park[1] = lane1_follows ? lane_park[0]
                                      : lane_miss[1] && !lane_merge[1] && !lane_alloc[1];
  assign lane_join = lane_miss & ~lane_park;

  always_comb begin
    lane_fill[0] = lane_merge[0] ? merge_fill[0] : first_free[lane_channel[0]];
    if (lane1_follows) begin
      lane_fill[1] = lane_fill[0];
    end else if (lane_merge[1]) begin
      lane_fill[1] = merge_fill[1];
    end else if (lane_alloc[0] && same_channel) begin
      lane_fill[1] = last_free[lane_channel[1]];
    end else begin
      lane_fill[1] = first_free[lane_channel[1]];
    end
    for (int lane = 0; lane < 2; lane++) begin
      lane_slot[lane] = slot_of(lane_channel[lane], lane_fill[lane]);
    end
  end

  // A lane that merges onto the fill whose replay starts in this cycle
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      merge_start[lane] = replay_start && lane_miss[lane]
                       && lane_channel[lane] == replay_channel
                       && lane_match[lane][replay_id];
    end
  end

  // ==========================================================================
  // Waiting lookups and the replay walk
  // ==========================================================================

  logic [WAITS-1:0] wait_valid;

  dmsn_cache_waits #(
      .WAITS(WAITS),
      .FILL_SLOTS(FILL_SLOTS)
  ) u_waits (
      .clk           (clk),
      .rst_n         (rst_n),
      .wait_free     (wait_free),
      .lane_join     (lane_join),
      .lane_alloc    (lane_alloc),
      .lane_fill     (lane_slot),
      .lane_lookup   (s1_lookup_q),
      .lane_wait     (lane_wait),
      .replay_take   (replay_take),
      .completed_fill(completion_fill),
      .merge_start   (merge_start),
      .walking       (walking),
      .replay_start  (replay_start),
      .replay_fill   (replay_fill),
      .replay_entry  (replay_entry),
      .replay_lookup (replay_lookup),
      .replay_last   (replay_last),
      .wait_valid    (wait_valid)
  );

  // ==========================================================================
  // Fill tables, wait lists and completions per channel
  // ==========================================================================

  logic                                                                 replay_s1;
  logic                                                                 invalidate_s1;
  logic        [  CHANNELS-1:0]                                         complete;
  fill_id_t    [  CHANNELS-1:0]                                         complete_fill;
  fill_slot_t  [  CHANNELS-1:0]                                         complete_slot;
  logic        [  CHANNELS-1:0][     KEPT_BEATS-1:0][AXI_DATA_BITS-1:0] channel_landing;
  logic        [  CHANNELS-1:0][          FILLS-1:0]                    channel_valid;
  logic        [  CHANNELS-1:0][          FILLS-1:0]                    channel_issued;
  logic        [  CHANNELS-1:0][          FILLS-1:0]                    channel_returned;
  logic        [  CHANNELS-1:0][          FILLS-1:0]                    channel_started;
  logic        [  CHANNELS-1:0][          FILLS-1:0]                    channel_stale;
  logic        [  CHANNELS-1:0][          FILLS-1:0]                    channel_error;
  logic        [  CHANNELS-1:0][                1:0]                    park_push;
  logic        [  CHANNELS-1:0]                                         park_pop;
  logic        [  CHANNELS-1:0]                                         park_valid;
  logic        [           1:0][$bits(lookup_t)-1:0]                    park_data;
  fill_count_t [  CHANNELS-1:0]                                         request_count;

  // Probe nets
  fill_count_t [  CHANNELS-1:0]                                         fills_in_flight;
  park_count_t [  CHANNELS-1:0]                                         parked_count;
  logic        [  CHANNELS-1:0][                1:0]                    park_pushes;
  logic        [FILL_SLOTS-1:0]                                         fills_valid;
  logic        [FILL_SLOTS-1:0]                                         fills_stale;

  assign replay_s1 = (s1_op_q == OP_REPLAY);
  assign invalidate_s1 = (s1_op_q == OP_INVALIDATE);
  assign park_data[0] = s1_lookup_q[0];
  assign park_data[1] = s1_lookup_q[1];

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    localparam channel_t CHANNEL = channel_t'(channel);

    logic     [1:0] alloc;
    fill_id_t [1:0] alloc_fill;

    always_comb begin
      for (int lane = 0; lane < 2; lane++) begin
        alloc[lane] = lane_alloc[lane] && lane_channel[lane] == CHANNEL;
        alloc_fill[lane] = lane_fill[lane];
        park_push[channel][lane] = lane_park[lane] && lane_channel[lane] == CHANNEL;
      end
    end

    dmsn_cache_fills u_fills (
        .clk              (clk),
        .rst_n            (rst_n),
        .lane_record      ({s1_lookup_q[1].record, s1_lookup_q[0].record}),
        .lane_match       (channel_match[channel]),
        .first_free       (first_free[channel]),
        .last_free        (last_free[channel]),
        .free_count       (fill_free[channel]),
        .alloc            (alloc),
        .alloc_fill       (alloc_fill),
        .invalidate       (invalidate_s1 && lane_channel[0] == CHANNEL),
        .invalidate_record(s1_lookup_q[0].record),
        .replay_read      (replay_take && replay_channel == CHANNEL),
        .replay_start     (replay_start && replay_channel == CHANNEL),
        .replay_fill      (replay_id),
        .landing_data     (channel_landing[channel]),
        .release_entry    (replay_s1 && s1_last_q && s1_channel == CHANNEL),
        .release_fill     (s1_id),
        .fill_valid       (channel_valid[channel]),
        .fill_issued      (channel_issued[channel]),
        .fill_returned    (channel_returned[channel]),
        .fill_started     (channel_started[channel]),
        .fill_stale       (channel_stale[channel]),
        .fill_error       (channel_error[channel]),
        .request_count    (request_count[channel]),
        .complete         (complete[channel]),
        .complete_fill    (complete_fill[channel]),
        .cache_axi_valid  (cache_axi_valid[channel]),
        .cache_axi_id     (cache_axi_id[channel]),
        .cache_axi_record (cache_axi_record[channel]),
        .axi_cache_ready  (axi_cache_ready[channel]),
        .axi_cache_valid  (axi_cache_valid[channel]),
        .axi_cache_id     (axi_cache_id[channel]),
        .axi_cache_data   (axi_cache_data[channel]),
        .axi_cache_last   (axi_cache_last[channel]),
        .axi_cache_error  (axi_cache_error[channel])
    );

    // Lookups parked for a fill entry, in arrival order
    assign park_pop[channel] = reentry_take && reentry_channel == CHANNEL;

    dmsn_fifo_dual #(
        .WIDTH($bits(lookup_t)),
        .DEPTH(CHANNEL_WAITS)
    ) u_parked (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (park_push[channel]),
        .push_data(park_data),
        .pop      (park_pop[channel]),
        .pop_valid(park_valid[channel]),
        .pop_data (park_head[channel]),
        .count    (park_count[channel])
    );

    assign complete_slot[channel] = slot_of(CHANNEL, complete_fill[channel]);
    assign fills_in_flight[channel] = fill_count_t'(FILLS) - fill_free[channel];
    assign parked_count[channel] = park_count[channel];
    assign park_pushes[channel] = 2'(park_push[channel][0]) + 2'(park_push[channel][1]);
    assign fills_valid[channel*FILLS+:FILLS] = channel_valid[channel];
    assign fills_stale[channel*FILLS+:FILLS] = channel_stale[channel];
  end

  // Completed fills of both channels queue for the one replay port, channel
  // 0 first when both complete in one cycle
  logic       [                     1:0] completion_push;
  fill_slot_t [                     1:0] completion_data;
  logic       [$clog2(FILL_SLOTS+1)-1:0] completion_count;

  always_comb begin
    completion_push = '0;
    completion_data = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      completion_push[channel] = complete[channel];
      completion_data[channel] = complete_slot[channel];
    end
  end

  dmsn_fifo_dual #(
      .WIDTH(FILL_SLOT_BITS),
      .DEPTH(FILL_SLOTS)
  ) u_completions (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (completion_push),
      .push_data(completion_data),
      .pop      (replay_start),
      .pop_valid(completion_valid),
      .pop_data (completion_fill),
      .count    (completion_count)
  );

  // ==========================================================================
  // s1: replay, install and invalidation
  // ==========================================================================

  logic                                             replay_stale;
  logic                                             replay_error;
  logic                                             install;
  lru_t                                             lru_set;
  logic         [CACHE_WAYS-1:0]                    valid_set;
  logic         [CACHE_WAYS-1:0]                    usable_set;
  way_t                                             install_way;
  logic         [KEPT_BEATS-1:0][AXI_DATA_BITS-1:0] landing_data;
  record_data_t                                     landing_record;

  assign replay_stale = channel_stale[s1_channel][s1_id];
  assign replay_error = channel_error[s1_channel][s1_id];

  // Another fill for the record may have installed it already, so install
  // only when the probe misses. A set with every way retired takes nothing.
  assign usable_set = ~set_retired[0];
  assign install = replay_s1 && s1_first_q && !replay_stale && !replay_error && !hit[0]
                && (usable_set != '0);

  // A way that fails parity is free for the install, and a retired way is
  // never chosen
  assign lru_set = lru_q[probe_set[0]];
  assign valid_set = set_valid[0] & ~way_dead[0];

  always_comb begin
    install_way = lru_victim(lru_set);
    if (!usable_set[install_way]) begin
      for (int way = CACHE_WAYS - 1; way >= 0; way--) begin
        if (usable_set[way]) begin
          install_way = way_t'(way);
        end
      end
    end
    for (int way = CACHE_WAYS - 1; way >= 0; way--) begin
      if (!valid_set[way] && usable_set[way]) begin
        install_way = way_t'(way);
      end
    end
  end

  assign landing_data   = channel_landing[s1_channel];
  assign landing_record = record_data_t'(landing_data);

  // ==========================================================================
  // Scrub
  // ==========================================================================

  logic              scrub_read;
  logic              scrub_tag_bad;
  logic              scrub_data_bad;
  logic              scrub_data_good;
  logic              scrub_line_retired;
  set_t              scrub_check_set;
  way_t              scrub_check_way;
  record_t           scrub_check_record;
  logic              scrub_pass;
  word_flags_t [1:0] word_bad;

  dmsn_cache_scrub u_scrub (
      .clk            (clk),
      .rst_n          (rst_n),
      .scrub_enable   (regs_cache_scrub_enable && init_done_q),
      .tag_stage_idle (s1_op_q == OP_NONE),
      .repair_empty   (!repair_valid),
      .scrub_set      (scrub_set),
      .scrub_way      (scrub_way),
      .scrub_load_set (scrub_load_set),
      .line_valid     (tag_valid_q[scrub_set][scrub_way] && !scrub_line_retired),
      .line_loaded    (probe_set[0] == scrub_set),
      .line_tag       (set_tag[0][scrub_way]),
      .line_parity    (set_parity[0][scrub_way]),
      .scrub_read     (scrub_read),
      .lookup_hit     (lane_lookup & hit),
      .lookup_set     (probe_set),
      .lookup_way_hit (way_hit),
      .word_bad       (word_bad),
      .check_tag_bad  (scrub_tag_bad),
      .check_data_bad (scrub_data_bad),
      .check_data_good(scrub_data_good),
      .check_set      (scrub_check_set),
      .check_way      (scrub_check_way),
      .check_record   (scrub_check_record),
      .scrub_pass     (scrub_pass)
  );

  // ==========================================================================
  // Tag store
  // ==========================================================================

  lru_t [1:0]                 lru_next;
  lru_t                       lru_base1;
  logic [1:0][CACHE_WAYS-1:0] valid_next;
  logic [1:0][CACHE_WAYS-1:0] parity_next;

  always_comb begin
    lru_next[0] = lru_touch(lru_set, hit_way[0]);
    lru_base1 = (lane_lookup[0] && hit[0] && probe_set[1] == probe_set[0])
              ? lru_next[0] : lru_q[probe_set[1]];
    lru_next[1] = lru_touch(lru_base1, hit_way[1]);
  end

  // Each probing lane writes back its set's valid and parity row, with the
  // failing and retired ways cleared under fresh parity. Lane 0 also carries
  // the invalidation and the install, which wins over a clear of its way.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      valid_next[lane]  = set_valid[lane] & ~way_dead[lane];
      parity_next[lane] = (set_parity[lane] & ~way_dead[lane]) | (way_sum[lane] & way_dead[lane]);
    end
    if (invalidate_s1 && hit[0]) begin
      valid_next[0][hit_way[0]]  = 1'b0;
      parity_next[0][hit_way[0]] = ^probe_tag[0];
    end
    if (install) begin
      valid_next[0][install_way]  = 1'b1;
      parity_next[0][install_way] = !(^probe_tag[0]);
    end
  end

  // Lane 1 probes only with a lookup, never beside an install, and on a
  // shared set both lanes write the same row. A scrub clear comes first so
  // that the row writes win.
  always_ff @(posedge clk) begin
    if (sweep_active_q) begin
      for (int way = 0; way < CACHE_WAYS; way++) begin
        tag_q[sweep_set_q][way] <= '0;
      end
      tag_valid_q[sweep_set_q] <= '0;
      tag_parity_q[sweep_set_q] <= '0;
      lru_q[sweep_set_q] <= '0;
    end else begin
      if (lane_lookup[0] && hit[0]) begin
        lru_q[probe_set[0]] <= lru_next[0];
      end
      if (lane_lookup[1] && hit[1]) begin
        lru_q[probe_set[1]] <= lru_next[1];
      end
      // The set bits go in twice and cancel, which leaves the tag's parity
      if (scrub_tag_bad) begin
        tag_valid_q[scrub_check_set][scrub_check_way]  <= 1'b0;
        tag_parity_q[scrub_check_set][scrub_check_way] <= ^{scrub_check_record, scrub_check_set};
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (lane_probe[lane]) begin
          tag_valid_q[probe_set[lane]]  <= valid_next[lane];
          tag_parity_q[probe_set[lane]] <= parity_next[lane];
        end
      end
      if (install) begin
        tag_q[probe_set[0]][install_way] <= probe_tag[0];
        lru_q[probe_set[0]] <= lru_touch(lru_set, install_way);
      end
    end
  end

  // ==========================================================================
  // Data RAM
  // ==========================================================================

  logic        [          1:0]                       ram_read;
  logic        [          1:0][CACHE_INDEX_BITS-1:0] ram_read_address;
  logic        [          1:0][     STORED_BITS-1:0] ram_read_data;
  logic        [DATA_BITS-1:0]                       landing_bits;
  word_flags_t                                       landing_parity;
  logic        [          1:0]                       data_bad;

  // The scrub reads both copies in idle tag-stage cycles. The address
  // select is the idle decode alone, to keep it off the compare path.
  assign ram_read = (lane_lookup & hit) | {2{scrub_read}};

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      ram_read_address[lane] = (s1_op_q == OP_NONE) ? {scrub_set, scrub_way}
                                                    : {probe_set[lane], hit_way[lane]};
    end
  end

  // Stored word: parity of each 64-bit word above the record
  assign landing_bits = DATA_BITS'(landing_record);

  always_comb begin
    for (int word = 0; word < DATA_WORDS; word++) begin
      landing_parity[word] = ^landing_bits[word*CACHE_PARITY_WORD_BITS+:CACHE_PARITY_WORD_BITS];
    end
  end

  dmsn_ram_2r1w #(
      .DEPTH(CACHE_RECORDS),
      .WIDTH(STORED_BITS)
  ) u_data (
      .clk          (clk),
      .write_enable (install),
      .write_address({probe_set[0], install_way}),
      .write_data   ({landing_parity, landing_bits}),
      .read_enable  (ram_read),
      .read_address (ram_read_address),
      .read_data    (ram_read_data)
  );

  // Check at the RAM output, beside the lane register
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      for (int word = 0; word < DATA_WORDS; word++) begin
        word_bad[port][word] = ^{
          ram_read_data[port][DATA_BITS+word],
          ram_read_data[port][word*CACHE_PARITY_WORD_BITS+:CACHE_PARITY_WORD_BITS]
        };
      end
      data_bad[port] = (word_bad[port] != '0);
    end
  end

  // ==========================================================================
  // s2 and output
  // ==========================================================================

  logic       done_q;
  logic [1:0] lane_checked;
  logic [1:0] lane_failed;
  logic [1:0] first_failed;
  logic [1:0] hard_failed;
  set_t [1:0] checked_set;

  // A lookup answered from the RAM that fails its check is dropped and
  // retried. A retried lookup that fails again goes out with the error flag.
  assign lane_checked = s2_replay_q ? 2'b00 : s2_valid_q;
  assign lane_failed  = lane_checked & data_bad;
  assign first_failed = s2_retry_q ? 2'b00 : lane_failed;
  assign hard_failed  = s2_retry_q ? lane_failed : 2'b00;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q   <= '0;
      s2_replay_q  <= 1'b0;
      s2_retry_q   <= 1'b0;
      s2_reentry_q <= 1'b0;
      done_q       <= 1'b0;
      lane_valid_q <= '0;
    end else begin
      s2_valid_q   <= replay_s1 ? 2'b01 : (lane_lookup & hit);
      s2_replay_q  <= replay_s1;
      s2_retry_q   <= s1_retry_q;
      s2_reentry_q <= s1_reentry_q;
      done_q       <= invalidate_s1 && s1_command_q;
      lane_valid_q <= s2_valid_q & ~first_failed;
    end
  end

  always_ff @(posedge clk) begin
    if (replay_s1 || lane_lookup != 2'b00) begin
      s2_lookup_q <= s1_lookup_q;
      s2_way_q    <= hit_way;
      s2_error_q  <= replay_s1 && replay_error;
    end
    if (replay_s1) begin
      s2_landing_q <= landing_record;
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (s2_valid_q[lane]) begin
        lane_lookup_q[lane] <= s2_lookup_q[lane];
        lane_error_q[lane] <= (s2_replay_q && s2_error_q) || hard_failed[lane];
        lane_data_q[lane]   <= s2_replay_q ? s2_landing_q
                                           : record_data_t'(ram_read_data[lane][DATA_BITS-1:0]);
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      cache_compare_lane[lane].valid = lane_valid_q[lane];
      cache_compare_lane[lane].lookup = lane_lookup_q[lane];
      cache_compare_lane[lane].error = lane_error_q[lane];
      cache_compare_lane[lane].data = lane_data_q[lane];
      checked_set[lane] = s2_lookup_q[lane].record[SET_LOW+:SET_BITS];
    end
  end
  assign cache_command_invalidate_done = done_q;

  // ==========================================================================
  // Way health
  // ==========================================================================

  logic [1:0] lane_retire;
  logic       scrub_retire;

  dmsn_cache_health u_health (
      .clk            (clk),
      .sweep_active   (sweep_active_q),
      .sweep_set      (sweep_set_q),
      .probe_set      (probe_set),
      .probe_retired  (set_retired),
      .scrub_set      (scrub_set),
      .scrub_way      (scrub_way),
      .scrub_retired  (scrub_line_retired),
      .lane_checked   (lane_checked),
      .lane_bad       (data_bad),
      .checked_set    (checked_set),
      .checked_way    (s2_way_q),
      .lane_retire    (lane_retire),
      .scrub_data_bad (scrub_data_bad),
      .scrub_data_good(scrub_data_good),
      .scrub_check_set(scrub_check_set),
      .scrub_check_way(scrub_check_way),
      .scrub_retire   (scrub_retire),
      .install        (install),
      .install_set    (probe_set[0]),
      .install_way    (install_way)
  );

  // ==========================================================================
  // Repair queue
  // ==========================================================================

  logic    [1:0] repair_push;
  logic    [1:0] repair_push_retry;
  lookup_t [1:0] repair_push_lookup;
  logic          scrub_invalidate;
  lookup_t       scrub_lookup;

  // A scrub check never meets a lookup check, because the scrub reads only
  // in idle tag-stage cycles, so the two share slot 0
  assign scrub_invalidate = scrub_data_bad;

  always_comb begin
    scrub_lookup = '0;
    scrub_lookup.record = scrub_check_record;
    repair_push[0] = lane_failed[0] || scrub_invalidate;
    repair_push_retry[0] = first_failed[0];
    repair_push_lookup[0] = lane_failed[0] ? s2_lookup_q[0] : scrub_lookup;
    repair_push[1] = lane_failed[1];
    repair_push_retry[1] = first_failed[1];
    repair_push_lookup[1] = s2_lookup_q[1];
  end

  dmsn_cache_repair #(
      .DEPTH(REPAIRS)
  ) u_repair (
      .clk               (clk),
      .rst_n             (rst_n),
      .push              (repair_push),
      .push_retry        (repair_push_retry),
      .push_lookup       (repair_push_lookup),
      .repair_invalidated(repair_invalidated),
      .repair_retry      (repair_retry),
      .repair_lookup     (repair_lookup),
      .repair_count      (repair_count),
      .invalidate_take   (repair_invalidate_take),
      .retry_take        (retry_take)
  );

  // ==========================================================================
  // Counters, causes and parity log
  // ==========================================================================

  // A re-entered lookup was counted as a miss when it parked
  dmsn_cache_report u_report (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .lane_miss              (lane_miss & {1'b1, !s1_reentry_q}),
      .lane_probe             (lane_probe),
      .probe_set              (probe_set),
      .way_bad                (way_bad),
      .lane_counted           (lane_checked & {1'b1, !s2_reentry_q}),
      .lane_failed            (lane_failed),
      .hard_failed            (hard_failed),
      .lane_retire            (lane_retire),
      .checked_set            (checked_set),
      .checked_way            (s2_way_q),
      .word_bad               (word_bad),
      .scrub_tag_bad          (scrub_tag_bad),
      .scrub_data_bad         (scrub_data_bad),
      .scrub_retire           (scrub_retire),
      .scrub_set              (scrub_check_set),
      .scrub_way              (scrub_check_way),
      .scrub_pass             (scrub_pass),
      .cache_counts           (cache_counts),
      .cache_causes           (cache_causes),
      .cache_regs_parity_event(cache_regs_parity_event),
      .cache_regs_retired     (cache_regs_retired)
  );

  // Record fills in flight on either channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_ingress_fill_pending <= 1'b0;
    end else begin
      cache_ingress_fill_pending <= (fills_valid != '0);
    end
  end

endmodule
