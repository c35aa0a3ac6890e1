// ============================================================================
// dmsn_cache.sv : four-way record cache with per-channel miss tables
// ============================================================================

module dmsn_cache
  import dmsn_pkg::*;
  import dmsn_cache_pkg::*;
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
    output logic cache_ingress_fill_pending,

    // Observed by the bound checkers
    output logic [FILL_SLOTS-1:0] cache_top_fills_valid,
    output logic [FILL_SLOTS-1:0] cache_top_fills_stale
);

  if (FILL_SLOTS != (1 << FILL_SLOT_BITS) || FILL_SLOT_BITS != CHANNEL_BITS * (CHANNELS - 1) + FILL_BITS)
  begin : g_slot_check
    $error("fills per channel must be a power of two");
  end

  // ==========================================================================
  // State
  // ==========================================================================

  // Tags are flops without reset, cleared by the sweep after reset. The
  // parity bit makes every entry of tag, valid and parity XOR to zero.
  line_tag_t                                    tag_q                  [CACHE_SETS] [CACHE_WAYS];
  logic         [          CACHE_WAYS-1:0]      tag_valid_q            [CACHE_SETS];
  logic         [          CACHE_WAYS-1:0]      tag_parity_q           [CACHE_SETS];
  lru_t                                         lru_q                  [CACHE_SETS];

  logic                                         sweep_active_q;
  set_t                                         sweep_set_q;
  logic                                         init_done_q;

  // Stage s1
  op_e                                          s1_op_q;
  logic         [                     1:0]      s1_valid_q;
  logic                                         s1_command_q;
  logic                                         s1_retry_q;
  logic                                         s1_reentry_q;
  lookup_t      [                     1:0]      s1_lookup_q;
  fill_slot_t                                   s1_fill_q;
  logic                                         s1_first_q;
  logic                                         s1_last_q;
  channel_t     [                     1:0]      lane_channel;
  logic                                         replay_s1;
  logic                                         invalidate_s1;

  // Stage s2
  logic         [                     1:0]      s2_valid_q;
  logic                                         s2_reentry_q;
  lookup_t      [                     1:0]      s2_lookup_q;
  way_t         [                     1:0]      s2_way_q;

  // Arbitration
  logic                                         replay_take;
  logic                                         reentry_take;
  channel_t                                     reentry_channel;
  logic                                         repair_valid;
  logic                                         repair_invalidate_take;
  logic                                         retry_take;

  // Misses, fills and replays
  fill_count_t  [            CHANNELS-1:0]      fill_free;
  park_count_t  [            CHANNELS-1:0]      park_count;
  lookup_t      [            CHANNELS-1:0]      park_head;
  logic         [     WAIT_COUNT_BITS-1:0]      wait_free;
  logic         [               WAITS-1:0]      wait_valid;
  logic                                         walking;
  logic                                         completion_valid;
  logic                                         replay_start;
  fill_slot_t                                   replay_fill;
  channel_t                                     replay_channel;
  lookup_t                                      replay_lookup;
  logic                                         replay_last;
  logic                                         replay_error;
  logic                                         install;
  lru_t                                         lru_set;
  way_t                                         install_way;
  record_data_t                                 landing_record;
  logic         [                     1:0]      lane_alloc;
  logic         [                     1:0]      lane_merge;
  logic         [                     1:0]      lane_park;
  logic         [                     1:0]      lane_join;
  wait_t        [                     1:0]      lane_wait;
  logic         [                     1:0]      merge_start;

  // Probe nets
  logic         [            CHANNELS-1:0]      complete;
  fill_count_t  [            CHANNELS-1:0]      fills_in_flight;
  park_count_t  [            CHANNELS-1:0]      parked_count;
  logic         [            CHANNELS-1:0][1:0] park_pushes;
  logic         [          FILL_SLOTS-1:0]      fills_valid;
  logic         [          FILL_SLOTS-1:0]      fills_stale;
  fill_count_t  [            CHANNELS-1:0]      request_count;
  logic         [$clog2(FILL_SLOTS+1)-1:0]      completion_count;

  // Repairs and scrub
  logic                                         repair_invalidated;
  logic                                         repair_retry;
  lookup_t                                      repair_lookup;
  logic         [   REPAIR_COUNT_BITS-1:0]      repair_count;
  set_t                                         scrub_set;
  way_t                                         scrub_way;
  set_t                                         scrub_load_set;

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

  dmsn_cache_arbiter u_arbiter (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .init_done_q                    (init_done_q),
      .tracker_cache_valid            (tracker_cache_valid),
      .tracker_cache_lookup           (tracker_cache_lookup),
      .cache_tracker_ready            (cache_tracker_ready),
      .command_cache_invalidate_valid (command_cache_invalidate_valid),
      .command_cache_invalidate_record(command_cache_invalidate_record),
      .cache_command_invalidate_ready (cache_command_invalidate_ready),
      .walking                        (walking),
      .completion_valid               (completion_valid),
      .replay_start                   (replay_start),
      .replay_fill                    (replay_fill),
      .replay_lookup                  (replay_lookup),
      .replay_last                    (replay_last),
      .replay_take                    (replay_take),
      .wait_free                      (wait_free),
      .fill_free                      (fill_free),
      .park_count                     (park_count),
      .park_head                      (park_head),
      .reentry_channel                (reentry_channel),
      .reentry_take                   (reentry_take),
      .repair_count                   (repair_count),
      .repair_invalidated             (repair_invalidated),
      .repair_retry                   (repair_retry),
      .repair_lookup                  (repair_lookup),
      .repair_valid                   (repair_valid),
      .repair_invalidate_take         (repair_invalidate_take),
      .retry_take                     (retry_take),
      .scrub_load_set                 (scrub_load_set),
      .s1_op_q                        (s1_op_q),
      .s1_valid_q                     (s1_valid_q),
      .s1_command_q                   (s1_command_q),
      .s1_retry_q                     (s1_retry_q),
      .s1_reentry_q                   (s1_reentry_q),
      .s1_lookup_q                    (s1_lookup_q),
      .s1_fill_q                      (s1_fill_q),
      .s1_first_q                     (s1_first_q),
      .s1_last_q                      (s1_last_q),
      .lane_channel                   (lane_channel)
  );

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

  assign replay_s1 = (s1_op_q == OP_REPLAY);
  assign invalidate_s1 = (s1_op_q == OP_INVALIDATE);

  logic [1:0] lane_lookup;
  logic [1:0] lane_miss;

  assign lane_lookup = (s1_op_q == OP_LOOKUP) ? s1_valid_q : 2'b00;
  assign lane_miss   = lane_lookup & ~hit;

  // ==========================================================================
  // s1: misses, fills, replays and install
  // ==========================================================================

  dmsn_cache_misses u_misses (
      .clk             (clk),
      .rst_n           (rst_n),
      .replay_s1       (replay_s1),
      .invalidate_s1   (invalidate_s1),
      .s1_lookup_q     (s1_lookup_q),
      .s1_fill_q       (s1_fill_q),
      .s1_first_q      (s1_first_q),
      .s1_last_q       (s1_last_q),
      .s1_reentry_q    (s1_reentry_q),
      .s1_retry_q      (s1_retry_q),
      .lane_channel    (lane_channel),
      .lane_miss       (lane_miss),
      .hit             (hit),
      .probe_set       (probe_set),
      .set_valid       (set_valid),
      .set_retired     (set_retired),
      .way_dead        (way_dead),
      .lru_q           (lru_q),
      .install         (install),
      .lru_set         (lru_set),
      .install_way     (install_way),
      .landing_record  (landing_record),
      .replay_take     (replay_take),
      .reentry_take    (reentry_take),
      .reentry_channel (reentry_channel),
      .fill_free       (fill_free),
      .park_count      (park_count),
      .park_head       (park_head),
      .wait_free       (wait_free),
      .wait_valid      (wait_valid),
      .walking         (walking),
      .completion_valid(completion_valid),
      .replay_start    (replay_start),
      .replay_fill     (replay_fill),
      .replay_channel  (replay_channel),
      .replay_lookup   (replay_lookup),
      .replay_last     (replay_last),
      .replay_error    (replay_error),
      .lane_alloc      (lane_alloc),
      .lane_merge      (lane_merge),
      .lane_park       (lane_park),
      .lane_join       (lane_join),
      .lane_wait       (lane_wait),
      .merge_start     (merge_start),
      .complete        (complete),
      .fills_in_flight (fills_in_flight),
      .parked_count    (parked_count),
      .park_pushes     (park_pushes),
      .fills_valid     (fills_valid),
      .fills_stale     (fills_stale),
      .request_count   (request_count),
      .completion_count(completion_count),
      .cache_axi_valid (cache_axi_valid),
      .cache_axi_id    (cache_axi_id),
      .cache_axi_record(cache_axi_record),
      .axi_cache_ready (axi_cache_ready),
      .axi_cache_valid (axi_cache_valid),
      .axi_cache_id    (axi_cache_id),
      .axi_cache_data  (axi_cache_data),
      .axi_cache_last  (axi_cache_last),
      .axi_cache_error (axi_cache_error)
  );

  // Probe nets and lane outcomes that only the testbenches read
  wire probes_unused;
  assign probes_unused = ^{
    replay_channel,
    lane_alloc,
    lane_merge,
    lane_park,
    lane_wait[1],
    merge_start,
    complete,
    fills_in_flight,
    parked_count,
    park_pushes,
    request_count,
    completion_count
  };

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

  // ==========================================================================
  // Data check, s2 and output
  // ==========================================================================

  logic [1:0] lane_checked;
  logic [1:0] lane_failed;
  logic [1:0] first_failed;
  logic [1:0] hard_failed;
  set_t [1:0] checked_set;

  dmsn_cache_answer u_answer (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .replay_s1                    (replay_s1),
      .invalidate_s1                (invalidate_s1),
      .s1_command_q                 (s1_command_q),
      .s1_retry_q                   (s1_retry_q),
      .s1_reentry_q                 (s1_reentry_q),
      .s1_lookup_q                  (s1_lookup_q),
      .lane_lookup                  (lane_lookup),
      .hit                          (hit),
      .hit_way                      (hit_way),
      .replay_error                 (replay_error),
      .landing_record               (landing_record),
      .ram_read_data                (ram_read_data),
      .word_bad                     (word_bad),
      .data_bad                     (data_bad),
      .s2_valid_q                   (s2_valid_q),
      .s2_reentry_q                 (s2_reentry_q),
      .s2_lookup_q                  (s2_lookup_q),
      .s2_way_q                     (s2_way_q),
      .lane_checked                 (lane_checked),
      .lane_failed                  (lane_failed),
      .first_failed                 (first_failed),
      .hard_failed                  (hard_failed),
      .checked_set                  (checked_set),
      .cache_compare_lane           (cache_compare_lane),
      .cache_command_invalidate_done(cache_command_invalidate_done)
  );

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

  // Checker observation
  assign cache_top_fills_valid = fills_valid;
  assign cache_top_fills_stale = fills_stale;

endmodule

