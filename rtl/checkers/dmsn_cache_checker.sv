// ============================================================================
// dmsn_cache_checker.sv : record cache assertions
// ============================================================================

module dmsn_cache_checker
  import dmsn_pkg::*;
#(
    parameter int WAITS   = 4 * FILLS,
    parameter int REPAIRS = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        cache_init_done,
    input logic         [         1:0] tracker_cache_valid,
    input lookup_t      [         1:0] tracker_cache_lookup,
    input logic                        cache_tracker_ready,
    input record_lane_t [         1:0] cache_compare_lane,
    input logic                        command_cache_invalidate_valid,
    input record_t                     command_cache_invalidate_record,
    input logic                        cache_command_invalidate_ready,
    input logic         [CHANNELS-1:0] cache_axi_valid,
    input fill_id_t     [CHANNELS-1:0] cache_axi_id,
    input record_t      [CHANNELS-1:0] cache_axi_record,
    input logic         [CHANNELS-1:0] axi_cache_ready,
    input logic         [CHANNELS-1:0] axi_cache_valid,
    input fill_id_t     [CHANNELS-1:0] axi_cache_id,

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
    input logic [CHANNELS-1:0] reentry_ready,
    input logic reentry_take,
    input logic s1_reentry_q,
    input logic s1_retry_q,

    // Waiting pool, completions and replay
    input logic [WAITS-1:0] wait_valid,
    input logic [$clog2(WAITS+1)-1:0] wait_free,
    input logic [$clog2(WAITS)-1:0] lane_wait_0,
    input logic [$clog2(WAITS)-1:0] lane_wait_1,
    input logic [$clog2(WAITS)-1:0] wait_next[WAITS],
    input logic [$clog2(WAITS)-1:0] fill_head[CHANNELS*FILLS],
    input logic [$clog2(WAITS)-1:0] fill_tail[CHANNELS*FILLS],
    input logic [1:0] completion_push,
    input logic [$clog2(CHANNELS*FILLS+1)-1:0] completion_count,
    input logic completion_valid,
    input logic replay_take,
    input logic [$clog2(WAITS)-1:0] replay_entry,
    input logic replay_start,
    input logic [$clog2(CHANNELS*FILLS)-1:0] replay_fill,
    input record_t replay_record,
    input logic [$clog2(CHANNELS*FILLS)-1:0] s1_fill_q,
    input logic [1:0] s1_valid_q,
    input logic [1:0] s2_valid_q,
    input logic install,
    input logic [CACHE_WAYS-1:0] way_hit_0,
    input logic [CACHE_WAYS-1:0] way_hit_1,
    input logic [1:0] hit,
    input logic lookup_s1,
    input logic replay_s1,

    // Tag store and way health
    input logic [$clog2(CACHE_SETS)-1:0] sweep_set_q,
    input logic sweep_active_q,
    input logic [RECORD_BITS-$clog2(CACHE_SETS)-1:0] tag_q[CACHE_SETS][CACHE_WAYS],
    input logic [CACHE_WAYS-1:0] tag_valid_q[CACHE_SETS],
    input logic [CACHE_WAYS-1:0] tag_parity_q[CACHE_SETS],
    input logic [CACHE_WAYS-1:0] retired_q[CACHE_SETS],
    input logic [1:0] lane_probe,
    input logic [1:0] lane_lookup,
    input logic [$clog2(CACHE_SETS)-1:0] probe_set_0,
    input logic [$clog2(CACHE_SETS)-1:0] probe_set_1,
    input logic [CACHE_WAYS-1:0] way_bad_0,
    input logic [CACHE_WAYS-1:0] way_bad_1,
    input logic invalidate_hit,
    input logic [$clog2(CACHE_WAYS)-1:0] hit_way_0,
    input logic [$clog2(CACHE_WAYS)-1:0] install_way,
    input logic invalidate_s1,
    input logic s1_command_q,
    input lookup_t s1_lookup_0,
    input logic [1:0] lane_retire,
    input logic scrub_retire,
    input cache_retired_t cache_regs_retired,

    // Data checks and repairs
    input logic [1:0] first_failed,
    input logic [1:0] hard_failed,
    input logic [$clog2(REPAIRS+1)-1:0] repair_count,
    input logic [1:0] repair_push,
    input logic [1:0] repair_push_retry,
    input lookup_t [1:0] repair_push_lookup,
    input lookup_t repair_lookup,
    input logic repair_invalidated,
    input logic repair_retry,
    input logic repair_invalidate_take,
    input logic retry_take,

    // Scrub
    input logic scrub_enable,
    input logic scrub_read,
    input logic [$clog2(CACHE_SETS)-1:0] scrub_set,
    input logic [$clog2(CACHE_WAYS)-1:0] scrub_way,
    input logic scrub_tag_bad,
    input logic scrub_data_bad,
    input logic scrub_invalidate,
    input logic [$clog2(CACHE_SETS)-1:0] scrub_check_set,
    input logic [$clog2(CACHE_WAYS)-1:0] scrub_check_way,
    input logic scrub_pass,
    input parity_event_t cache_regs_parity_event
);

  localparam int FLIGHT_BITS = $clog2(WAITS + CHANNELS * CHANNEL_WAITS + REPAIRS + 8);
  localparam int SET_BITS = $clog2(CACHE_SETS);
  localparam int WAY_BITS = $clog2(CACHE_WAYS);
  localparam int FILL_SLOTS = CHANNELS * FILLS;

  // Queued repairs stay within what the lookups in s1 and s2 and the scrub
  // check can add once new lookups and re-entries are held back
  localparam int REPAIR_BOUND = 6;

  // A re-entry waits at most for the replays, repairs and commands ahead of
  // it. The bound is loose, to hold for every build.
  localparam int REENTRY_WAIT_LIMIT = 4 * FILL_SLOTS * 2 + 64;

  typedef logic [SET_BITS-1:0] set_t;
  typedef logic [WAY_BITS-1:0] way_t;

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

  install_not_retired :
  assert property (@(posedge clk) disable iff (!rst_n)
    install |-> !retired_q[probe_set_0][install_way]);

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

  reentry_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    s1_reentry_q |-> lookup_s1 && s1_valid_q == 2'b01);

  reentry_behind_repairs :
  assert property (@(posedge clk) disable iff (!rst_n) reentry_take |-> repair_count == '0);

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

  // The pool is not a power of two in every build (160 entries in the large
  // one), so an index of its width can name an entry past the end. Heads and
  // tails are checked for valid fills only, and links for entries that are
  // not a tail, because the flops behind them are never reset.
  logic [     WAITS-1:0] wait_tail;
  logic [     WAITS-1:0] link_in_pool;
  logic [FILL_SLOTS-1:0] ends_in_pool;

  always_comb begin
    wait_tail = '0;
    for (int slot = 0; slot < FILL_SLOTS; slot++) begin
      ends_in_pool[slot] = int'(fill_head[slot]) < WAITS && int'(fill_tail[slot]) < WAITS;
      if (fills_valid[slot] && int'(fill_tail[slot]) < WAITS) begin
        wait_tail[fill_tail[slot]] = 1'b1;
      end
    end
    for (int entry = 0; entry < WAITS; entry++) begin
      link_in_pool[entry] = int'(wait_next[entry]) < WAITS;
    end
  end

  wait_entry_in_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lane_join[0] |-> int'(lane_wait_0) < WAITS) and (lane_join[1] |-> int'(lane_wait_1) < WAITS)
    and (replay_take |-> int'(replay_entry) < WAITS));

  wait_ends_in_pool :
  assert property (@(posedge clk) disable iff (!rst_n) (fills_valid & ~ends_in_pool) == '0);

  wait_links_in_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wait_valid & ~wait_tail & ~link_in_pool) == '0);

  one_way_per_record :
  assert property (@(posedge clk) disable iff (!rst_n) cache_init_done |-> $onehot0(
      way_hit_0
  ) && $onehot0(
      way_hit_1
  ));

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
  // Tag parity
  // ==========================================================================

  // Every entry written in a cycle holds even parity in the next. A probing
  // lane writes back its whole set.
  logic [1:0] lane_cleared_q;
  set_t [1:0] lane_set_q;
  logic       install_q;
  logic       invalidated_q;
  logic       scrub_cleared_q;
  logic       swept_q;
  set_t       set0_q;
  way_t       install_way_q;
  way_t       invalidated_way_q;
  set_t       scrub_set_q;
  way_t       scrub_way_q;
  set_t       swept_set_q;
  logic       written_odd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_cleared_q  <= '0;
      install_q       <= 1'b0;
      invalidated_q   <= 1'b0;
      scrub_cleared_q <= 1'b0;
      swept_q         <= 1'b0;
    end else begin
      lane_cleared_q[0] <= !sweep_active_q && lane_probe[0];
      lane_cleared_q[1] <= !sweep_active_q && lane_probe[1];
      install_q         <= !sweep_active_q && install;
      invalidated_q     <= !sweep_active_q && invalidate_hit;
      scrub_cleared_q   <= !sweep_active_q && scrub_tag_bad;
      swept_q           <= sweep_active_q;
    end
  end

  always_ff @(posedge clk) begin
    lane_set_q[0]     <= probe_set_0;
    lane_set_q[1]     <= probe_set_1;
    set0_q            <= probe_set_0;
    install_way_q     <= install_way;
    invalidated_way_q <= hit_way_0;
    scrub_set_q       <= scrub_check_set;
    scrub_way_q       <= scrub_check_way;
    swept_set_q       <= sweep_set_q;
  end

  function automatic logic entry_odd(input set_t set, input way_t way);
    return ^{tag_q[set][way], tag_valid_q[set][way], tag_parity_q[set][way]};
  endfunction

  always_comb begin
    written_odd = 1'b0;
    for (int way = 0; way < CACHE_WAYS; way++) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (lane_cleared_q[lane] && entry_odd(lane_set_q[lane], way_t'(way))) begin
          written_odd = 1'b1;
        end
      end
      if (swept_q && entry_odd(swept_set_q, way_t'(way))) begin
        written_odd = 1'b1;
      end
    end
    if (install_q && entry_odd(set0_q, install_way_q)) begin
      written_odd = 1'b1;
    end
    if (invalidated_q && entry_odd(set0_q, invalidated_way_q)) begin
      written_odd = 1'b1;
    end
    if (scrub_cleared_q && entry_odd(scrub_set_q, scrub_way_q)) begin
      written_odd = 1'b1;
    end
  end

  tag_written_even :
  assert property (@(posedge clk) disable iff (!rst_n) !written_odd);

  retired_never_hits :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((retired_q[probe_set_0] & way_hit_0) == '0) && ((retired_q[probe_set_1] & way_hit_1) == '0));

  tag_bad_misses :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((way_bad_0 & way_hit_0) == '0) && ((way_bad_1 & way_hit_1) == '0));

  // ==========================================================================
  // Scrub
  // ==========================================================================

  // The scrub reads a line only in a cycle in which the tag stage is idle
  // and nothing writes that line
  logic line_written;

  always_comb begin
    line_written = sweep_active_q;
    if (install && probe_set_0 == scrub_set && install_way == scrub_way) begin
      line_written = 1'b1;
    end
    if (invalidate_hit && probe_set_0 == scrub_set && hit_way_0 == scrub_way) begin
      line_written = 1'b1;
    end
    if (scrub_tag_bad && scrub_check_set == scrub_set && scrub_check_way == scrub_way) begin
      line_written = 1'b1;
    end
    if (lane_probe[0] && probe_set_0 == scrub_set) begin
      line_written = 1'b1;
    end
    if (lane_probe[1] && probe_set_1 == scrub_set) begin
      line_written = 1'b1;
    end
  end

  scrub_idle_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_read |-> scrub_enable && cache_init_done && !lookup_s1 && !replay_s1 && !invalidate_s1
                   && lane_probe == 2'b00);

  scrub_line_unwritten :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_read |-> !line_written);

  // The tag entry comes through the lane 0 multiplexers, idle on its set
  scrub_reads_loaded_set :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_read |-> probe_set_0 == scrub_set);

  scrub_reads_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_read |-> tag_valid_q[scrub_set][scrub_way] && !retired_q[scrub_set][scrub_way]);

  scrub_check_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) (scrub_tag_bad || scrub_data_bad) |-> $past(
      scrub_read
  ));

  scrub_held_when_off :
  assert property (@(posedge clk) disable iff (!rst_n) !scrub_enable |=> $stable(
      {scrub_set, scrub_way}
  ));

  // ==========================================================================
  // Repairs
  // ==========================================================================

  localparam int NEXT_BITS = $clog2(REPAIRS + 1) + 1;

  logic [NEXT_BITS-1:0] repair_next;

  assign repair_next = NEXT_BITS'(repair_count) + NEXT_BITS'(repair_push[0])
                     + NEXT_BITS'(repair_push[1]);

  repair_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) int'(repair_next) <= REPAIRS);

  repair_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(repair_count) <= REPAIR_BOUND);

  repair_take_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    (repair_invalidate_take || retry_take) |-> repair_count != '0 && !(repair_invalidate_take && retry_take));

  retry_after_invalidation_taken :
  assert property (@(posedge clk) disable iff (!rst_n) repair_invalidated |-> repair_retry);

  // The invalidation of a retried record is in s1 at the latest in the cycle
  // in which the retry is taken, so the retry probes the tags after it.
  logic    invalidation_passed_q;
  record_t invalidation_record_q;
  logic    internal_invalidate_s1;

  assign internal_invalidate_s1 = invalidate_s1 && !s1_command_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      invalidation_passed_q <= 1'b0;
    end else if (retry_take) begin
      invalidation_passed_q <= 1'b0;
    end else if (internal_invalidate_s1) begin
      invalidation_passed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (internal_invalidate_s1) begin
      invalidation_record_q <= s1_lookup_0.record;
    end
  end

  retry_after_invalidation :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry_take |-> (internal_invalidate_s1 && s1_lookup_0.record == repair_lookup.record)
                   || (invalidation_passed_q && invalidation_record_q == repair_lookup.record));

  retry_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    s1_retry_q |-> lookup_s1 && s1_valid_q == 2'b01);

  retry_ahead_of_lookups :
  assert property (@(posedge clk) disable iff (!rst_n)
    repair_count != '0 |-> !cache_tracker_ready && !reentry_take);

  failure_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) (first_failed & hard_failed) == '0);

  hard_failure_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
    hard_failed[0] |=> cache_compare_lane[0].valid && cache_compare_lane[0].error);

  parity_event_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cache_regs_parity_event.valid));

  // ==========================================================================
  // Retired ways
  // ==========================================================================

  retire_on_failure :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lane_retire[0] |-> first_failed[0] || hard_failed[0])
    and (lane_retire[1] |-> first_failed[1] || hard_failed[1])
    and (scrub_retire |-> scrub_data_bad));

  retired_counted :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 cache_regs_retired.count == $past(
      cache_regs_retired.count
  ) + 16'($past(
      lane_retire[0]
  )) + 16'($past(
      lane_retire[1]
  )) + 16'($past(
      scrub_retire
  )));

  retire_logged_hard :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lane_retire != '0 || scrub_retire) |=> cache_regs_parity_event.valid
                                            && cache_regs_parity_event.kind == PARITY_HARD);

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

  way_retired :
  cover property (@(posedge clk) disable iff (!rst_n) lane_retire != '0 || scrub_retire);

  tag_failure_on_lookup :
  cover property (@(posedge clk) disable iff (!rst_n)
    (lane_lookup[0] && way_bad_0 != '0) || (lane_lookup[1] && way_bad_1 != '0));

  // A retried lookup that misses is then answered from its fill
  lookup_t retried_q;
  logic    retried_missed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retried_missed_q <= 1'b0;
    end else if (s1_retry_q && lane_miss[0]) begin
      retried_missed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_retry_q && lane_miss[0]) begin
      retried_q <= s1_lookup_0;
    end
  end

  data_failure_retried_from_fill :
  cover property (@(posedge clk) disable iff (!rst_n)
    retried_missed_q && cache_compare_lane[0].valid && cache_compare_lane[0].lookup == retried_q
    && !cache_compare_lane[0].error);

  data_failure_twice :
  cover property (@(posedge clk) disable iff (!rst_n) hard_failed != '0);

  scrub_tag_failure :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_tag_bad);

  scrub_data_failure :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_data_bad);

  // A scrub invalidation and a command invalidation of one record in
  // consecutive cycles, in either order
  record_t scrub_record_q;
  logic    scrub_queued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_queued_q <= 1'b0;
    end else if (scrub_invalidate) begin
      scrub_queued_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_invalidate) begin
      scrub_record_q <= repair_push_lookup[0].record;
    end
  end

  scrub_meets_command_invalidation :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_queued_q && invalidate_s1 && $past(
      invalidate_s1
  ) && s1_lookup_0.record == scrub_record_q && $past(
      s1_lookup_0.record
  ) == scrub_record_q && (s1_command_q != $past(
      s1_command_q
  )));

  lookup_visits_scrub_line :
  cover property (@(posedge clk) disable iff (!rst_n)
    scrub_enable && ((lane_lookup[0] && probe_set_0 == scrub_set && way_hit_0[scrub_way])
                  || (lane_lookup[1] && probe_set_1 == scrub_set && way_hit_1[scrub_way])));

  retry_waits_for_fill :
  cover property (@(posedge clk) disable iff (!rst_n) repair_invalidated && fill_free[0] == '0);

  repairs_queued :
  cover property (@(posedge clk) disable iff (!rst_n) int'(repair_count) >= 3);

  scrub_pass_done :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_pass);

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

  assign retry_in_progress = (retries_q != '0) || s1_retry_q
                          || ((retry_wait_q & wait_valid) != '0);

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
    .cache_axi_valid                (cache_axi_valid),
    .cache_axi_id                   (cache_axi_id),
    .cache_axi_record               (cache_axi_record),
    .axi_cache_ready                (axi_cache_ready),
    .axi_cache_valid                (axi_cache_valid),
    .axi_cache_id                   (axi_cache_id),
    .fill_valid                     (channel_valid),
    .fill_issued                    (channel_issued),
    .fill_returned                  (channel_returned),
    .fill_started                   (channel_started),
    .fill_stale                     (channel_stale),
    .fill_error                     (channel_error),
    .fills_valid                    (fills_valid),
    .fills_stale                    (fills_stale),
    .fill_free                      (fill_free),
    .request_count                  (request_count),
    .complete                       (complete),
    .lane_match                     (lane_match),
    .lane_channel                   ({lane_channel[1][0], lane_channel[0][0]}),
    .lane_alloc                     (lane_alloc),
    .lane_park                      (lane_park),
    .lane_join                      (lane_join),
    .lane_miss                      (lane_miss),
    .lane_merge                     (lane_merge),
    .lane_fill_0                    (lane_fill[0]),
    .lane_fill_1                    (lane_fill[1]),
    .merge_start                    (merge_start),
    .park_count                     (park_count),
    .park_push                      (park_push),
    .park_pop                       (park_pop),
    .park_valid                     (park_valid),
    .fills_in_flight                (fills_in_flight),
    .parked_count                   (parked_count),
    .park_pushes                    (park_pushes),
    .reentry_ready                  (reentry_ready),
    .reentry_take                   (reentry_take),
    .s1_reentry_q                   (s1_reentry_q),
    .s1_retry_q                     (s1_retry_q),
    .wait_valid                     (wait_valid),
    .wait_free                      (wait_free),
    .lane_wait_0                    (lane_wait[0]),
    .lane_wait_1                    (lane_wait[1]),
    .wait_next                      (u_waits.wait_next_q),
    .fill_head                      (u_waits.fill_head_q),
    .fill_tail                      (u_waits.fill_tail_q),
    .completion_push                (completion_push),
    .completion_count               (completion_count),
    .completion_valid               (completion_valid),
    .replay_take                    (replay_take),
    .replay_entry                   (replay_entry),
    .replay_start                   (replay_start),
    .replay_fill                    (replay_fill),
    .replay_record                  (replay_lookup.record),
    .s1_fill_q                      (s1_fill_q),
    .s1_valid_q                     (s1_valid_q),
    .s2_valid_q                     (s2_valid_q),
    .install                        (install),
    .way_hit_0                      (way_hit[0]),
    .way_hit_1                      (way_hit[1]),
    .hit                            (hit),
    .lookup_s1                      (s1_op_q == OP_LOOKUP),
    .replay_s1                      (replay_s1),
    .sweep_set_q                    (sweep_set_q),
    .sweep_active_q                 (sweep_active_q),
    .tag_q                          (tag_q),
    .tag_valid_q                    (tag_valid_q),
    .tag_parity_q                   (tag_parity_q),
    .retired_q                      (u_health.retired_q),
    .lane_probe                     (lane_probe),
    .lane_lookup                    (lane_lookup),
    .probe_set_0                    (probe_set[0]),
    .probe_set_1                    (probe_set[1]),
    .way_bad_0                      (way_bad[0]),
    .way_bad_1                      (way_bad[1]),
    .invalidate_hit                 (invalidate_s1 && hit[0]),
    .hit_way_0                      (hit_way[0]),
    .install_way                    (install_way),
    .invalidate_s1                  (invalidate_s1),
    .s1_command_q                   (s1_command_q),
    .s1_lookup_0                    (s1_lookup_q[0]),
    .lane_retire                    (lane_retire),
    .scrub_retire                   (scrub_retire),
    .cache_regs_retired             (cache_regs_retired),
    .first_failed                   (first_failed),
    .hard_failed                    (hard_failed),
    .repair_count                   (repair_count),
    .repair_push                    (repair_push),
    .repair_push_retry              (repair_push_retry),
    .repair_push_lookup             (repair_push_lookup),
    .repair_lookup                  (repair_lookup),
    .repair_invalidated             (repair_invalidated),
    .repair_retry                   (repair_retry),
    .repair_invalidate_take         (repair_invalidate_take),
    .retry_take                     (retry_take),
    .scrub_enable                   (regs_cache_scrub_enable && init_done_q),
    .scrub_read                     (scrub_read),
    .scrub_set                      (scrub_set),
    .scrub_way                      (scrub_way),
    .scrub_tag_bad                  (scrub_tag_bad),
    .scrub_data_bad                 (scrub_data_bad),
    .scrub_invalidate               (scrub_invalidate),
    .scrub_check_set                (scrub_check_set),
    .scrub_check_way                (scrub_check_way),
    .scrub_pass                     (scrub_pass),
    .cache_regs_parity_event        (cache_regs_parity_event)
);
