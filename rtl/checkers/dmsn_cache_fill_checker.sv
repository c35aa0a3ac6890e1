// ============================================================================
// dmsn_cache_fill_checker.sv : record cache fills, wait lists and completions
// ============================================================================

module dmsn_cache_fill_checker
  import dmsn_pkg::*;
#(
    parameter int WAITS = 4 * FILLS
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic     [CHANNELS-1:0] cache_axi_valid,
    input fill_id_t [CHANNELS-1:0] cache_axi_id,
    input record_t  [CHANNELS-1:0] cache_axi_record,
    input logic     [CHANNELS-1:0] axi_cache_ready,
    input logic     [CHANNELS-1:0] axi_cache_valid,
    input fill_id_t [CHANNELS-1:0] axi_cache_id,

    // Fill tables
    input logic [CHANNELS-1:0][FILLS-1:0] fill_valid,
    input logic [CHANNELS-1:0][FILLS-1:0] fill_issued,
    input logic [CHANNELS-1:0][FILLS-1:0] fill_returned,
    input logic [CHANNELS-1:0][FILLS-1:0] fill_started,
    input logic [CHANNELS-1:0][FILLS-1:0] fill_stale,
    input logic [CHANNELS-1:0][FILLS-1:0] fill_error,
    input logic [CHANNELS*FILLS-1:0] fills_valid,
    input logic [CHANNELS*FILLS-1:0] fills_stale,
    input logic [CHANNELS-1:0][$clog2(FILLS+1)-1:0] fill_free,
    input logic [CHANNELS-1:0][$clog2(FILLS+1)-1:0] request_count,
    input logic [CHANNELS-1:0] complete,
    input logic [1:0][FILLS-1:0] lane_match,
    input logic [1:0] lane_channel,
    input logic [1:0] lane_alloc,
    input logic [1:0] lane_park,
    input logic [1:0] lane_join,
    input logic [1:0] lane_miss,
    input logic [1:0] lane_merge,
    input fill_id_t lane_fill_0,
    input fill_id_t lane_fill_1,
    input logic [1:0] merge_start,

    // Wait lists and re-entries
    input logic [CHANNELS-1:0][$clog2(CHANNEL_WAITS+1)-1:0] park_count,
    input logic [CHANNELS-1:0][1:0] park_push,
    input logic [CHANNELS-1:0] park_pop,
    input logic [CHANNELS-1:0] park_valid,
    input logic [CHANNELS-1:0][$clog2(FILLS+1)-1:0] fills_in_flight,
    input logic [CHANNELS-1:0][$clog2(CHANNEL_WAITS+1)-1:0] parked_count,
    input logic [CHANNELS-1:0][1:0] park_pushes,
    input logic s1_reentry_q,
    input logic s1_retry_q,

    // Waiting pool, completions and replay
    input logic [WAITS-1:0] wait_valid,
    input logic [$clog2(WAITS+1)-1:0] wait_free,
    input logic [$clog2(WAITS)-1:0] lane_wait_0,
    input logic [$clog2(WAITS)-1:0] lane_wait_1,
    input logic [1:0] completion_push,
    input logic [$clog2(CHANNELS*FILLS+1)-1:0] completion_count,
    input logic completion_valid,
    input logic replay_take,
    input logic [$clog2(WAITS)-1:0] replay_entry,
    input logic replay_start,
    input logic [$clog2(CHANNELS*FILLS)-1:0] replay_fill,
    input logic replay_last,
    input logic [1:0][$clog2(CHANNELS*FILLS)-1:0] lane_slot,
    input record_t replay_record,
    input logic [$clog2(CHANNELS*FILLS)-1:0] s1_fill_q,
    input logic install,
    input logic [1:0] hit,
    input logic invalidate_s1,
    input lookup_t s1_lookup_0
);

  localparam int FILL_SLOTS = CHANNELS * FILLS;

  // A re-entry waits at most for the replays, repairs and commands ahead of
  // it. The bound is loose, to hold for every build.
  localparam int REENTRY_WAIT_LIMIT = 4 * FILL_SLOTS * 2 + 64;

  // ==========================================================================
  // Fill channels and wait lists
  // ==========================================================================

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    dmsn_handshake_checker #(
        .WIDTH(FILL_BITS + RECORD_BITS)
    ) u_fill_checker (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (cache_axi_valid[channel]),
        .ready  (axi_cache_ready[channel]),
        .payload({cache_axi_id[channel], cache_axi_record[channel]})
    );

    // Every fill ID of a channel is out at most once
    return_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
      axi_cache_valid[channel] |-> fill_valid[channel][axi_cache_id[channel]]
                                   && fill_issued[channel][axi_cache_id[channel]]
                                   && !fill_returned[channel][axi_cache_id[channel]]);

    request_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
      cache_axi_valid[channel] |-> fill_valid[channel][cache_axi_id[channel]]
                                   && fill_issued[channel][cache_axi_id[channel]]
                                   && !fill_returned[channel][cache_axi_id[channel]]);

    // Two channels interleave records by bit 0
    if (CHANNELS > 1) begin : g_interleaved
      request_on_own_channel :
      assert property (@(posedge clk) disable iff (!rst_n)
        cache_axi_valid[channel] |-> cache_axi_record[channel][0] == (channel != 0));
    end

    fill_free_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(fill_free[channel]) == FILLS - $countones(
        fill_valid[channel]
    ));

    // Queued requests are the valid fills not yet issued, one of them
    // possibly in the request register
    requests_counted :
    assert property (@(posedge clk) disable iff (!rst_n) int'(request_count[channel]) == $countones(
        fill_valid[channel] & ~fill_issued[channel]
    ));

    started_after_return :
    assert property (@(posedge clk) disable iff (!rst_n)
      (fill_started[channel] & ~fill_returned[channel] & fill_valid[channel]) == '0);

    // Wait list
    parked_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(park_count[channel]) + int'(park_push[channel][0]) + int'(park_push[channel][1])
      - int'(park_pop[channel]) <= CHANNEL_WAITS);

    park_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) park_pop[channel] |-> park_valid[channel]);

    park_valid_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
      park_valid[channel] == (park_count[channel] != '0));

    // Nothing waits on a list while its channel has free entries for long
    logic [$clog2(REENTRY_WAIT_LIMIT+1)-1:0] waited_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waited_q <= '0;
      end else if (park_pop[channel] || park_count[channel] == '0) begin
        waited_q <= '0;
      end else if (fill_free[channel] != '0 && int'(waited_q) < REENTRY_WAIT_LIMIT) begin
        waited_q <= waited_q + 1'b1;
      end
    end

    parked_reenter :
    assert property (@(posedge clk) disable iff (!rst_n) int'(waited_q) < REENTRY_WAIT_LIMIT);

    park_on_full_table :
    cover property (@(posedge clk) disable iff (!rst_n)
      park_push[channel] != '0 && fill_free[channel] == '0);

    park_list_full :
    cover property (@(posedge clk) disable iff (!rst_n) int'(park_count[channel]) == CHANNEL_WAITS);

    two_parked_in_one_cycle :
    cover property (@(posedge clk) disable iff (!rst_n) park_push[channel] == 2'b11);

    reentry_taken :
    cover property (@(posedge clk) disable iff (!rst_n) park_pop[channel]);

    // Probe nets
    probes_agree :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(fills_in_flight[channel]) == $countones(
        fill_valid[channel]
    ) && parked_count[channel] == park_count[channel] && int'(park_pushes[channel]) == $countones(
        park_push[channel]
    ));
  end

  // ==========================================================================
  // Fill tables and allocation
  // ==========================================================================

  logic [FILL_BITS-1:0] s1_id;
  logic                 s1_channel;

  assign s1_id = s1_fill_q[FILL_BITS-1:0];
  assign s1_channel = (CHANNELS > 1) ? s1_fill_q[$clog2(FILL_SLOTS)-1] : 1'b0;

  install_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
    install |-> fill_valid[s1_channel][s1_id] && !fill_stale[s1_channel][s1_id]
                && !fill_error[s1_channel][s1_id]);

  // At most one fill of a channel takes merges for a record
  merge_unique :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      lane_match[0]
  ) && $onehot0(
      lane_match[1]
  ));

  alloc_free_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lane_alloc[0] |-> !fill_valid[lane_channel[0]][lane_fill_0])
    and (lane_alloc[1] |-> !fill_valid[lane_channel[1]][lane_fill_1]));

  alloc_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    &lane_alloc && lane_channel[0] == lane_channel[1] |-> lane_fill_0 != lane_fill_1);

  lane_outcome_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lane_park & lane_join) == '0 && (lane_park | lane_join) == lane_miss);

  // Re-entries and retries find their fill entry free
  reentry_never_parks :
  assert property (@(posedge clk) disable iff (!rst_n) (s1_reentry_q || s1_retry_q) |-> !lane_park[0]);

  // A lookup allocates only when nobody of its channel is parked
  alloc_behind_nobody :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lane_alloc[0] && !s1_reentry_q && !s1_retry_q |-> park_count[lane_channel[0]] == '0)
    and (lane_alloc[1] |-> park_count[lane_channel[1]] == '0));

  wait_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lane_join[0] |-> !wait_valid[lane_wait_0]) and (lane_join[1] |-> !wait_valid[lane_wait_1]));

  wait_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) &lane_join |-> lane_wait_0 != lane_wait_1);

  wait_free_counted :
  assert property (@(posedge clk) disable iff (!rst_n) int'(wait_free) == WAITS - $countones(
      wait_valid
  ));

  // ==========================================================================
  // Waiting pool indices
  // ==========================================================================

  wait_entry_in_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lane_join[0] |-> int'(lane_wait_0) < WAITS) and (lane_join[1] |-> int'(lane_wait_1) < WAITS)
    and (replay_take |-> int'(replay_entry) < WAITS));

  // The waits checker tests the list ends of the valid fills against its own
  // copy of the entries in use, which must follow the fill tables
  logic [FILL_SLOTS-1:0] live_fills;

  dmsn_cache_live_fills #(
      .FILL_SLOTS(FILL_SLOTS)
  ) u_live_fills (
      .clk        (clk),
      .rst_n      (rst_n),
      .lane_alloc (lane_alloc),
      .lane_fill  (lane_slot),
      .replay_take(replay_take),
      .replay_last(replay_last),
      .replay_fill(replay_fill),
      .live       (live_fills)
  );

  live_fills_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) live_fills == fills_valid);

  // ==========================================================================
  // Completions
  // ==========================================================================

  // Queued completions are the returned fills whose replay has not started
  logic [FILL_SLOTS-1:0] waiting_replay;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      waiting_replay[channel*FILLS+:FILLS] = fill_valid[channel] & fill_returned[channel]
                                           & ~fill_started[channel];
    end
  end

  // The flat views that the top-level checker reads
  logic [FILL_SLOTS-1:0] valid_flat;
  logic [FILL_SLOTS-1:0] stale_flat;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      valid_flat[channel*FILLS+:FILLS] = fill_valid[channel];
      stale_flat[channel*FILLS+:FILLS] = fill_stale[channel];
    end
  end

  flat_views_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
    fills_valid == valid_flat && fills_stale == stale_flat);

  completions_counted :
  assert property (@(posedge clk) disable iff (!rst_n) int'(completion_count) == $countones(
      waiting_replay
  ));

  completion_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(completion_count) + int'(completion_push[0]) + int'(completion_push[1]) <= FILL_SLOTS);

  replay_of_completed :
  assert property (@(posedge clk) disable iff (!rst_n)
    replay_start |-> completion_valid && waiting_replay[replay_fill]);

  replay_of_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) replay_take |-> wait_valid[replay_entry]);

  merge_start_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) merge_start != '0 |-> replay_start);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // A fill turns stale only when an invalidation names its record
  logic [CHANNELS-1:0][FILLS-1:0] stale_before_q;
  logic [CHANNELS-1:0][FILLS-1:0] turned_stale;
  logic [CHANNELS-1:0][FILLS-1:0] returned_all;

  always_ff @(posedge clk) begin
    stale_before_q <= fill_stale;
  end

  assign turned_stale = fill_valid & fill_stale & ~stale_before_q;
  assign returned_all = fill_returned;

  miss_merged :
  cover property (@(posedge clk) disable iff (!rst_n) lane_merge[0]);

  invalidate_waited_line :
  cover property (@(posedge clk) disable iff (!rst_n) (turned_stale & ~returned_all) != '0);

  invalidate_returned_fill :
  cover property (@(posedge clk) disable iff (!rst_n) (turned_stale & returned_all) != '0);

  fill_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) fill_free[0] == '0);

  wait_pool_full :
  cover property (@(posedge clk) disable iff (!rst_n) wait_free == '0);

  fill_error_waits :
  cover property (@(posedge clk) disable iff (!rst_n) (fill_valid & fill_error) != '0);

  reentry_hits :
  cover property (@(posedge clk) disable iff (!rst_n) s1_reentry_q && hit[0]);

  reentry_merges :
  cover property (@(posedge clk) disable iff (!rst_n) s1_reentry_q && lane_merge[0]);

  reentry_allocates :
  cover property (@(posedge clk) disable iff (!rst_n) s1_reentry_q && lane_alloc[0]);

  merge_at_install_start :
  cover property (@(posedge clk) disable iff (!rst_n) merge_start != '0);

  invalidation_at_install_start :
  cover property (@(posedge clk) disable iff (!rst_n)
    replay_start && invalidate_s1 && s1_lookup_0.record == replay_record);

  if (CHANNELS > 1) begin : g_two_channels
    both_channels_complete :
    cover property (@(posedge clk) disable iff (!rst_n) complete == '1);
  end

endmodule

bind dmsn_cache_misses dmsn_cache_fill_checker #(
    .WAITS(WAITS)
) u_cache_fill_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .cache_axi_valid (cache_axi_valid),
    .cache_axi_id    (cache_axi_id),
    .cache_axi_record(cache_axi_record),
    .axi_cache_ready (axi_cache_ready),
    .axi_cache_valid (axi_cache_valid),
    .axi_cache_id    (axi_cache_id),
    .fill_valid      (channel_valid),
    .fill_issued     (channel_issued),
    .fill_returned   (channel_returned),
    .fill_started    (channel_started),
    .fill_stale      (channel_stale),
    .fill_error      (channel_error),
    .fills_valid     (fills_valid),
    .fills_stale     (fills_stale),
    .fill_free       (fill_free),
    .request_count   (request_count),
    .complete        (complete),
    .lane_match      (lane_match),
    .lane_channel    ({lane_channel[1][0], lane_channel[0][0]}),
    .lane_alloc      (lane_alloc),
    .lane_park       (lane_park),
    .lane_join       (lane_join),
    .lane_miss       (lane_miss),
    .lane_merge      (lane_merge),
    .lane_fill_0     (lane_fill[0]),
    .lane_fill_1     (lane_fill[1]),
    .merge_start     (merge_start),
    .park_count      (park_count),
    .park_push       (park_push),
    .park_pop        (park_pop),
    .park_valid      (park_valid),
    .fills_in_flight (fills_in_flight),
    .parked_count    (parked_count),
    .park_pushes     (park_pushes),
    .s1_reentry_q    (s1_reentry_q),
    .s1_retry_q      (s1_retry_q),
    .wait_valid      (wait_valid),
    .wait_free       (wait_free),
    .lane_wait_0     (lane_wait[0]),
    .lane_wait_1     (lane_wait[1]),
    .completion_push (completion_push),
    .completion_count(completion_count),
    .completion_valid(completion_valid),
    .replay_take     (replay_take),
    .replay_entry    (replay_entry),
    .replay_start    (replay_start),
    .replay_fill     (replay_fill),
    .replay_last     (replay_last),
    .lane_slot       (lane_slot),
    .replay_record   (replay_lookup.record),
    .s1_fill_q       (s1_fill_q),
    .install         (install),
    .hit             (hit),
    .invalidate_s1   (invalidate_s1),
    .s1_lookup_0     (s1_lookup_q[0])
);
