// ============================================================================
// dmsn_cache.sv : four-way record cache with miss table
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

    // Fills
    output logic                        cache_axi_valid,
    output logic    [    FILL_BITS-1:0] cache_axi_id,
    output record_t                     cache_axi_record,
    input  logic                        axi_cache_ready,
    input  logic                        axi_cache_valid,
    input  logic    [    FILL_BITS-1:0] axi_cache_id,
    input  logic    [AXI_DATA_BITS-1:0] axi_cache_data,
    input  logic                        axi_cache_last,
    input  logic                        axi_cache_error,

    // Parity
    input  logic           regs_cache_scrub_enable,
    output counter_steps_t cache_counts,
    output causes_t        cache_causes,
    output parity_event_t  cache_regs_parity_event,

    // Rate match
    output logic cache_ingress_fill_pending
);

  localparam int SET_BITS = $clog2(CACHE_SETS);
  localparam int WAY_BITS = $clog2(CACHE_WAYS);
  localparam int LINE_TAG_BITS = RECORD_BITS - SET_BITS;
  localparam int CACHE_INDEX_BITS = $clog2(CACHE_RECORDS);
  localparam int KEPT_BEATS = RECORD_KEPT_BYTES * 8 / AXI_DATA_BITS;
  localparam int RECORD_BEAT_BITS = $clog2(RECORD_BEATS);
  localparam logic [RECORD_BEAT_BITS-1:0] KEPT_LIMIT = RECORD_BEAT_BITS'(KEPT_BEATS);
  localparam int WAITS = 2 * FILLS;
  localparam int WAIT_BITS = $clog2(WAITS);
  localparam int WAIT_COUNT_BITS = $clog2(WAITS + 1);
  localparam int FILL_COUNT_BITS = $clog2(FILLS + 1);
  localparam int DATA_BITS = $bits(record_data_t);
  localparam int DATA_WORDS = DATA_BITS / CACHE_PARITY_WORD_BITS;
  localparam int STORED_BITS = DATA_BITS + DATA_WORDS;
  localparam int REPAIRS = 8;
  localparam int REPAIR_COUNT_BITS = $clog2(REPAIRS + 1);

  typedef logic [SET_BITS-1:0] set_t;
  typedef logic [WAY_BITS-1:0] way_t;
  typedef logic [LINE_TAG_BITS-1:0] line_tag_t;
  typedef logic [FILL_BITS-1:0] fill_t;
  typedef logic [WAIT_BITS-1:0] wait_t;
  typedef logic [2:0] lru_t;
  typedef logic [DATA_WORDS-1:0] word_flags_t;

  typedef enum logic [1:0] {
    OP_NONE       = 2'd0,
    OP_LOOKUP     = 2'd1,
    OP_INVALIDATE = 2'd2,
    OP_REPLAY     = 2'd3
  } op_e;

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
  line_tag_t                           tag_q           [CACHE_SETS] [CACHE_WAYS];
  logic         [      CACHE_WAYS-1:0] tag_valid_q     [CACHE_SETS];
  logic         [      CACHE_WAYS-1:0] tag_parity_q    [CACHE_SETS];
  lru_t                                lru_q           [CACHE_SETS];

  logic                                sweep_active_q;
  set_t                                sweep_set_q;
  logic                                init_done_q;

  // Fill table
  logic         [           FILLS-1:0] fill_valid_q;
  logic         [           FILLS-1:0] fill_issued_q;
  logic         [           FILLS-1:0] fill_returned_q;
  logic         [           FILLS-1:0] fill_started_q;
  logic         [           FILLS-1:0] fill_to_replay;
  logic         [           FILLS-1:0] fill_stale_q;
  logic         [           FILLS-1:0] fill_error_q;
  record_t                             fill_record_q   [     FILLS];
  wait_t                               fill_head_q     [     FILLS];
  wait_t                               fill_tail_q     [     FILLS];
  logic         [RECORD_BEAT_BITS-1:0] fill_beat_q     [     FILLS];
  logic         [ FILL_COUNT_BITS-1:0] fill_free_q;

  // Waiting lookups, one linked list per fill
  logic         [           WAITS-1:0] wait_valid_q;
  lookup_t                             wait_lookup_q   [     WAITS];
  wait_t                               wait_next_q     [     WAITS];
  logic         [ WAIT_COUNT_BITS-1:0] wait_free_q;

  // Replay walk
  logic                                walking_q;
  fill_t                               walk_fill_q;
  wait_t                               walk_entry_q;

  // Stage s1
  op_e                                 s1_op_q;
  logic         [                 1:0] s1_valid_q;
  logic                                s1_command_q;
  logic                                s1_retry_q;
  lookup_t      [                 1:0] s1_lookup_q;
  fill_t                               s1_fill_q;
  logic                                s1_first_q;
  logic                                s1_last_q;

  // Stage s2
  logic         [                 1:0] s2_valid_q;
  logic                                s2_replay_q;
  logic                                s2_error_q;
  logic                                s2_retry_q;
  lookup_t      [                 1:0] s2_lookup_q;
  way_t         [                 1:0] s2_way_q;
  record_data_t                        s2_landing_q;

  // Output
  logic         [                 1:0] lane_valid_q;
  lookup_t      [                 1:0] lane_lookup_q;
  logic         [                 1:0] lane_error_q;
  record_data_t [                 1:0] lane_data_q;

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
  // retried lookups and new lookups
  logic                            replay_any;
  fill_t                           replay_next;
  logic                            replay_start;
  logic                            replay_wants;
  logic    [                  1:0] lanes_new;
  logic    [                  1:0] lanes_s1;
  logic                            space_ok;
  logic                            retry_space_ok;
  logic                            lookup_take;
  logic                            invalidate_take;
  logic                            replay_take;
  logic                            repair_invalidate_take;
  logic                            retry_take;
  fill_t                           replay_fill;
  wait_t                           replay_entry;
  logic                            replay_last;

  logic                            repair_valid;
  logic                            repair_invalidated;
  logic                            repair_retry;
  lookup_t                         repair_lookup;
  logic    [REPAIR_COUNT_BITS-1:0] repair_count;
  logic                            repair_wants;
  set_t                            scrub_set;
  way_t                            scrub_way;
  set_t                            scrub_load_set;

  assign replay_wants = walking_q || replay_any;
  assign lanes_new = 2'(tracker_cache_valid[0]) + 2'(tracker_cache_valid[1]);
  assign lanes_s1 = (s1_op_q == OP_LOOKUP) ? 2'(s1_valid_q[0]) + 2'(s1_valid_q[1]) : 2'd0;

  // Every lane in s1 and every new lane may miss, so each needs a fill entry
  // and a waiting entry in reserve. A retried lookup waits for its own.
  assign space_ok = (fill_free_q >= FILL_COUNT_BITS'(lanes_s1) + FILL_COUNT_BITS'(lanes_new))
                 && (wait_free_q >= WAIT_COUNT_BITS'(lanes_s1) + WAIT_COUNT_BITS'(lanes_new));
  assign retry_space_ok = (fill_free_q > FILL_COUNT_BITS'(lanes_s1))
                       && (wait_free_q > WAIT_COUNT_BITS'(lanes_s1));

  // A queued repair holds back new lookups, so that its retry enters ahead
  // of them and the queue stays within its depth.
  assign repair_valid = (repair_count != '0);
  assign repair_wants = repair_valid && !repair_invalidated;

  assign cache_command_invalidate_ready = init_done_q && !replay_wants && !repair_wants;
  assign cache_tracker_ready = init_done_q && !replay_wants && !command_cache_invalidate_valid
                            && !repair_valid && space_ok;

  assign replay_take = init_done_q && replay_wants;
  assign repair_invalidate_take = init_done_q && !replay_wants && repair_wants;
  assign invalidate_take = command_cache_invalidate_valid && cache_command_invalidate_ready;
  assign retry_take = init_done_q && !replay_wants && !command_cache_invalidate_valid
                   && repair_invalidated && repair_retry && retry_space_ok;
  assign lookup_take = (tracker_cache_valid != 2'b00) && cache_tracker_ready;

  assign replay_fill = walking_q ? walk_fill_q : replay_next;
  assign replay_entry = walking_q ? walk_entry_q : fill_head_q[replay_fill];
  assign replay_last = (replay_entry == fill_tail_q[replay_fill]);
  assign replay_start = replay_take && !walking_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q <= 1'b0;
    end else if (replay_take) begin
      walking_q <= !replay_last;
    end
  end

  always_ff @(posedge clk) begin
    if (replay_take) begin
      walk_fill_q  <= replay_fill;
      walk_entry_q <= wait_next_q[replay_entry];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_op_q      <= OP_NONE;
      s1_valid_q   <= '0;
      s1_command_q <= 1'b0;
      s1_retry_q   <= 1'b0;
    end else begin
      s1_command_q <= invalidate_take;
      s1_retry_q   <= retry_take;
      if (replay_take) begin
        s1_op_q <= OP_REPLAY;
        s1_valid_q <= 2'b01;
      end else if (repair_invalidate_take || invalidate_take) begin
        s1_op_q <= OP_INVALIDATE;
        s1_valid_q <= 2'b00;
      end else if (retry_take) begin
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
      s1_lookup_q[0] <= wait_lookup_q[replay_entry];
      s1_fill_q      <= replay_fill;
      s1_first_q     <= !walking_q;
      s1_last_q      <= replay_last;
    end else if (repair_invalidate_take || retry_take) begin
      s1_lookup_q[0] <= repair_lookup;
    end else if (invalidate_take) begin
      s1_lookup_q[0]        <= '0;
      s1_lookup_q[0].record <= command_cache_invalidate_record;
    end else if (lookup_take) begin
      s1_lookup_q <= tracker_cache_lookup;
    end else begin
      s1_lookup_q[0].record[SET_BITS-1:0] <= scrub_load_set;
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
  logic      [1:0][CACHE_WAYS-1:0] way_sum;
  logic      [1:0][CACHE_WAYS-1:0] way_bad;
  logic      [1:0][CACHE_WAYS-1:0] way_hit;
  logic      [1:0]                 hit;
  way_t      [1:0]                 hit_way;

  // Replays and invalidations probe on lane 0
  assign lane_probe = (s1_op_q == OP_LOOKUP) ? s1_valid_q : {1'b0, s1_op_q != OP_NONE};

  // The parity of every way is checked beside its compare. A failing way
  // does not hit and is cleared in the tag store below.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      probe_set[lane] = s1_lookup_q[lane].record[SET_BITS-1:0];
      probe_tag[lane] = s1_lookup_q[lane].record[RECORD_BITS-1:SET_BITS];
      set_valid[lane] = tag_valid_q[probe_set[lane]];
      set_parity[lane] = tag_parity_q[probe_set[lane]];
      hit_way[lane] = '0;
      for (int way = 0; way < CACHE_WAYS; way++) begin
        set_tag[lane][way] = tag_q[probe_set[lane]][way];
        way_sum[lane][way] = ^set_tag[lane][way];
        way_bad[lane][way] = way_sum[lane][way] ^ set_valid[lane][way] ^ set_parity[lane][way];
        way_hit[lane][way] = set_valid[lane][way] && !way_bad[lane][way]
                          && (set_tag[lane][way] == probe_tag[lane]);
        if (way_hit[lane][way]) begin
          hit_way[lane] = way_t'(way);
        end
      end
      hit[lane] = |way_hit[lane];
    end
  end

  // ==========================================================================
  // s1: miss table lookup and allocation
  // ==========================================================================

  logic  [1:0]            lane_lookup;
  logic  [1:0]            lane_miss;
  logic  [1:0][FILLS-1:0] fill_match;
  logic  [1:0]            lane_merge;
  fill_t [1:0]            merge_fill;
  fill_t                  fill_first_free;
  fill_t                  fill_last_free;
  wait_t                  wait_first_free;
  wait_t                  wait_last_free;
  logic  [1:0]            lane_alloc;
  logic                   lane1_follows;
  fill_t [1:0]            lane_fill;
  wait_t [1:0]            lane_wait;

  assign lane_lookup = (s1_op_q == OP_LOOKUP) ? s1_valid_q : 2'b00;
  assign lane_miss   = lane_lookup & ~hit;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      merge_fill[lane] = '0;
      for (int fill = 0; fill < FILLS; fill++) begin
        fill_match[lane][fill] = fill_valid_q[fill] && !fill_stale_q[fill]
                              && !fill_returned_q[fill]
                              && (fill_record_q[fill] == s1_lookup_q[lane].record);
        if (fill_match[lane][fill]) begin
          merge_fill[lane] = fill_t'(fill);
        end
      end
      lane_merge[lane] = |fill_match[lane];
    end
  end

  // Free fill and waiting entries from both ends of their maps
  always_comb begin
    fill_first_free = '0;
    fill_last_free  = '0;
    for (int fill = FILLS - 1; fill >= 0; fill--) begin
      if (!fill_valid_q[fill]) begin
        fill_first_free = fill_t'(fill);
      end
    end
    for (int fill = 0; fill < FILLS; fill++) begin
      if (!fill_valid_q[fill]) begin
        fill_last_free = fill_t'(fill);
      end
    end
    wait_first_free = '0;
    wait_last_free  = '0;
    for (int entry = WAITS - 1; entry >= 0; entry--) begin
      if (!wait_valid_q[entry]) begin
        wait_first_free = wait_t'(entry);
      end
    end
    for (int entry = 0; entry < WAITS; entry++) begin
      if (!wait_valid_q[entry]) begin
        wait_last_free = wait_t'(entry);
      end
    end
  end

  // Lane 1 joins lane 0's fill when both miss on one record
  assign lane1_follows = lane_miss[0] && lane_miss[1]
                      && (s1_lookup_q[0].record == s1_lookup_q[1].record);
  assign lane_alloc[0] = lane_miss[0] && !lane_merge[0];
  assign lane_alloc[1] = lane_miss[1] && !lane_merge[1] && !lane1_follows;

  always_comb begin
    lane_fill[0] = lane_merge[0] ? merge_fill[0] : fill_first_free;
    if (lane1_follows) begin
      lane_fill[1] = lane_fill[0];
    end else if (lane_merge[1]) begin
      lane_fill[1] = merge_fill[1];
    end else begin
      lane_fill[1] = lane_alloc[0] ? fill_last_free : fill_first_free;
    end
    lane_wait[0] = wait_first_free;
    lane_wait[1] = lane_miss[0] ? wait_last_free : wait_first_free;
  end

  // ==========================================================================
  // s1: replay, install and invalidation
  // ==========================================================================

  logic                                             replay_s1;
  logic                                             replay_stale;
  logic                                             replay_error;
  logic                                             install;
  logic                                             invalidate_s1;
  lru_t                                             lru_set;
  logic         [CACHE_WAYS-1:0]                    valid_set;
  way_t                                             install_way;
  logic         [KEPT_BEATS-1:0][AXI_DATA_BITS-1:0] landing_data;
  record_data_t                                     landing_record;

  assign replay_s1 = (s1_op_q == OP_REPLAY);
  assign invalidate_s1 = (s1_op_q == OP_INVALIDATE);
  assign replay_stale = fill_stale_q[s1_fill_q];
  assign replay_error = fill_error_q[s1_fill_q];

  // Another fill for the record may have installed it already, so install
  // only when the probe misses.
  assign install = replay_s1 && s1_first_q && !replay_stale && !replay_error && !hit[0];

  // A way that fails parity is free for the install
  assign lru_set = lru_q[probe_set[0]];
  assign valid_set = set_valid[0] & ~way_bad[0];

  always_comb begin
    install_way = lru_victim(lru_set);
    for (int way = CACHE_WAYS - 1; way >= 0; way--) begin
      if (!valid_set[way]) begin
        install_way = way_t'(way);
      end
    end
  end

  assign landing_record = record_data_t'(landing_data);

  // ==========================================================================
  // Scrub
  // ==========================================================================

  logic              scrub_read;
  logic              scrub_tag_bad;
  logic              scrub_data_bad;
  set_t              scrub_check_set;
  way_t              scrub_check_way;
  record_t           scrub_check_record;
  logic              scrub_pass;
  word_flags_t [1:0] word_bad;

  dmsn_cache_scrub u_scrub (
      .clk           (clk),
      .rst_n         (rst_n),
      .scrub_enable  (regs_cache_scrub_enable && init_done_q),
      .tag_stage_idle(s1_op_q == OP_NONE),
      .repair_empty  (!repair_valid),
      .scrub_set     (scrub_set),
      .scrub_way     (scrub_way),
      .scrub_load_set(scrub_load_set),
      .line_valid    (tag_valid_q[scrub_set][scrub_way]),
      .line_loaded   (probe_set[0] == scrub_set),
      .line_tag      (set_tag[0][scrub_way]),
      .line_parity   (set_parity[0][scrub_way]),
      .scrub_read    (scrub_read),
      .lookup_hit    (lane_lookup & hit),
      .lookup_set    (probe_set),
      .lookup_way_hit(way_hit),
      .word_bad      (word_bad),
      .check_tag_bad (scrub_tag_bad),
      .check_data_bad(scrub_data_bad),
      .check_set     (scrub_check_set),
      .check_way     (scrub_check_way),
      .check_record  (scrub_check_record),
      .scrub_pass    (scrub_pass)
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
  // failing ways cleared under fresh parity. Lane 0 also carries the
  // invalidation and the install, which wins over a clear of its way.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      valid_next[lane]  = set_valid[lane] & ~way_bad[lane];
      parity_next[lane] = (set_parity[lane] & ~way_bad[lane]) | (way_sum[lane] & way_bad[lane]);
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
      if (scrub_tag_bad) begin
        tag_valid_q[scrub_check_set][scrub_check_way] <= 1'b0;
        tag_parity_q[scrub_check_set][scrub_check_way] <= ^scrub_check_record[RECORD_BITS-1:SET_BITS];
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
  // Landing buffers: one slot per fill, one bank per kept beat
  // ==========================================================================

  logic beat_kept;

  assign beat_kept = axi_cache_valid && (fill_beat_q[axi_cache_id] < KEPT_LIMIT);

  for (genvar beat = 0; beat < KEPT_BEATS; beat++) begin : g_landing
    localparam logic [RECORD_BEAT_BITS-1:0] BEAT_INDEX = RECORD_BEAT_BITS'(beat);
    dmsn_ram_1r1w #(
        .DEPTH(FILLS),
        .WIDTH(AXI_DATA_BITS)
    ) u_landing (
        .clk          (clk),
        .write_enable (beat_kept && fill_beat_q[axi_cache_id] == BEAT_INDEX),
        .write_address(axi_cache_id),
        .write_data   (axi_cache_data),
        .read_enable  (replay_take),
        .read_address (replay_fill),
        .read_data    (landing_data[beat])
    );
  end

  // ==========================================================================
  // Fill table
  // ==========================================================================

  logic                return_last;
  logic                request_load;
  logic                request_any;
  fill_t               request_fill;
  logic                request_valid_q;
  fill_t               request_fill_q;
  record_t             request_record_q;
  logic    [FILLS-1:0] request_pending;

  assign return_last = axi_cache_valid && axi_cache_last;

  // Returned fills wait for the replay engine, lowest index first
  assign fill_to_replay = fill_returned_q & ~fill_started_q;

  always_comb begin
    replay_next = '0;
    for (int fill = FILLS - 1; fill >= 0; fill--) begin
      if (fill_to_replay[fill]) begin
        replay_next = fill_t'(fill);
      end
    end
  end

  assign replay_any = |fill_to_replay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q    <= '0;
      fill_issued_q   <= '0;
      fill_returned_q <= '0;
      fill_started_q  <= '0;
      fill_free_q     <= FILL_COUNT_BITS'(FILLS);
      for (int fill = 0; fill < FILLS; fill++) begin
        fill_beat_q[fill] <= '0;
      end
    end else begin
      fill_free_q <= fill_free_q
                   - FILL_COUNT_BITS'(lane_alloc[0]) - FILL_COUNT_BITS'(lane_alloc[1])
                   + FILL_COUNT_BITS'(replay_s1 && s1_last_q);
      for (int lane = 0; lane < 2; lane++) begin
        if (lane_alloc[lane]) begin
          fill_valid_q[lane_fill[lane]]    <= 1'b1;
          fill_issued_q[lane_fill[lane]]   <= 1'b0;
          fill_returned_q[lane_fill[lane]] <= 1'b0;
          fill_started_q[lane_fill[lane]]  <= 1'b0;
        end
      end
      if (replay_s1 && s1_last_q) begin
        fill_valid_q[s1_fill_q] <= 1'b0;
      end
      if (request_load && request_any) begin
        fill_issued_q[request_fill] <= 1'b1;
      end
      if (axi_cache_valid) begin
        fill_beat_q[axi_cache_id] <= axi_cache_last ? '0 : fill_beat_q[axi_cache_id] + 1'b1;
      end
      if (return_last) begin
        fill_returned_q[axi_cache_id] <= 1'b1;
      end
      if (replay_start) begin
        fill_started_q[replay_fill] <= 1'b1;
      end
    end
  end

  // Stale and error marks live as long as the entry and are set anew at
  // allocation, so they need no reset.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (lane_alloc[lane]) begin
        fill_record_q[lane_fill[lane]] <= s1_lookup_q[lane].record;
        fill_stale_q[lane_fill[lane]]  <= 1'b0;
        fill_error_q[lane_fill[lane]]  <= 1'b0;
      end
    end
    if (invalidate_s1) begin
      for (int fill = 0; fill < FILLS; fill++) begin
        if (fill_valid_q[fill] && fill_record_q[fill] == s1_lookup_q[0].record) begin
          fill_stale_q[fill] <= 1'b1;
        end
      end
    end
    if (axi_cache_valid && axi_cache_error) begin
      fill_error_q[axi_cache_id] <= 1'b1;
    end
  end

  // ==========================================================================
  // Waiting lists
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= '0;
      wait_free_q  <= WAIT_COUNT_BITS'(WAITS);
    end else begin
      wait_free_q <= wait_free_q
                   - WAIT_COUNT_BITS'(lane_miss[0]) - WAIT_COUNT_BITS'(lane_miss[1])
                   + WAIT_COUNT_BITS'(replay_take);
      if (replay_take) begin
        wait_valid_q[replay_entry] <= 1'b0;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (lane_miss[lane]) begin
          wait_valid_q[lane_wait[lane]] <= 1'b1;
        end
      end
    end
  end

  // A new entry goes to the tail of its fill's list. When both lanes join
  // one fill in a cycle, lane 1 is linked behind lane 0.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (lane_miss[lane]) begin
        wait_lookup_q[lane_wait[lane]] <= s1_lookup_q[lane];
      end
    end
    if (lane_miss[0]) begin
      if (lane_alloc[0]) begin
        fill_head_q[lane_fill[0]] <= lane_wait[0];
      end else begin
        wait_next_q[fill_tail_q[lane_fill[0]]] <= lane_wait[0];
      end
      fill_tail_q[lane_fill[0]] <= lane_wait[0];
    end
    if (lane_miss[1]) begin
      if (lane_alloc[1]) begin
        fill_head_q[lane_fill[1]] <= lane_wait[1];
      end else if (lane_miss[0] && lane_fill[0] == lane_fill[1]) begin
        wait_next_q[lane_wait[0]] <= lane_wait[1];
      end else begin
        wait_next_q[fill_tail_q[lane_fill[1]]] <= lane_wait[1];
      end
      fill_tail_q[lane_fill[1]] <= lane_wait[1];
    end
  end

  // ==========================================================================
  // Fill requests
  // ==========================================================================

  assign request_pending = fill_valid_q & ~fill_issued_q;
  assign request_load = !request_valid_q || axi_cache_ready;

  always_comb begin
    request_fill = '0;
    request_any  = 1'b0;
    for (int fill = FILLS - 1; fill >= 0; fill--) begin
      if (request_pending[fill]) begin
        request_fill = fill_t'(fill);
        request_any  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (request_load) begin
      request_valid_q <= request_any;
    end
  end

  always_ff @(posedge clk) begin
    if (request_load && request_any) begin
      request_fill_q   <= request_fill;
      request_record_q <= fill_record_q[request_fill];
    end
  end

  assign cache_axi_valid = request_valid_q;
  assign cache_axi_id = request_fill_q;
  assign cache_axi_record = request_record_q;

  // ==========================================================================
  // s2 and output
  // ==========================================================================

  logic       done_q;
  logic [1:0] lane_checked;
  logic [1:0] lane_failed;
  logic [1:0] first_failed;
  logic [1:0] hard_failed;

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
      done_q       <= 1'b0;
      lane_valid_q <= '0;
    end else begin
      s2_valid_q   <= replay_s1 ? 2'b01 : (lane_lookup & hit);
      s2_replay_q  <= replay_s1;
      s2_retry_q   <= s1_retry_q;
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
      cache_compare_lane[lane].valid  = lane_valid_q[lane];
      cache_compare_lane[lane].lookup = lane_lookup_q[lane];
      cache_compare_lane[lane].error  = lane_error_q[lane];
      cache_compare_lane[lane].data   = lane_data_q[lane];
    end
  end
  assign cache_command_invalidate_done = done_q;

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

  record_t [1:0] checked_record;

  assign checked_record[0] = s2_lookup_q[0].record;
  assign checked_record[1] = s2_lookup_q[1].record;

  dmsn_cache_report u_report (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .lane_miss              (lane_miss),
      .lane_probe             (lane_probe),
      .probe_set              (probe_set),
      .way_bad                (way_bad),
      .lane_checked           (lane_checked),
      .lane_failed            (lane_failed),
      .hard_failed            (hard_failed),
      .checked_record         (checked_record),
      .checked_way            (s2_way_q),
      .word_bad               (word_bad),
      .scrub_tag_bad          (scrub_tag_bad),
      .scrub_data_bad         (scrub_data_bad),
      .scrub_set              (scrub_check_set),
      .scrub_way              (scrub_check_way),
      .scrub_pass             (scrub_pass),
      .cache_counts           (cache_counts),
      .cache_causes           (cache_causes),
      .cache_regs_parity_event(cache_regs_parity_event)
  );

  // Record fills in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_ingress_fill_pending <= 1'b0;
    end else begin
      cache_ingress_fill_pending <= (fill_valid_q != '0);
    end
  end

endmodule
