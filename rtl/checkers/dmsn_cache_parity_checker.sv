// ============================================================================
// dmsn_cache_parity_checker.sv : record cache parity, scrub and repair assertions
// ============================================================================

module dmsn_cache_parity_checker
  import dmsn_pkg::*;
#(
    parameter int REPAIRS = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               cache_init_done,
    input logic               cache_tracker_ready,
    input record_lane_t [1:0] cache_compare_lane,

    // Stage s1
    input logic [CHANNELS-1:0][$clog2(FILLS+1)-1:0] fill_free,
    input logic [1:0] lane_miss,
    input logic reentry_take,
    input logic s1_retry_q,
    input logic [1:0] s1_valid_q,
    input logic install,
    input logic [CACHE_WAYS-1:0] way_hit_0,
    input logic [CACHE_WAYS-1:0] way_hit_1,
    input logic lookup_s1,
    input logic replay_s1,

    // Tag store and way health
    input logic [$clog2(CACHE_SETS)-1:0] sweep_set_q,
    input logic sweep_active_q,
    input logic [RECORD_BITS-$clog2(CACHE_SETS)-1:0] tag_q[CACHE_SETS][CACHE_WAYS],
    input logic [CACHE_WAYS-1:0] tag_valid_q[CACHE_SETS],
    input logic [CACHE_WAYS-1:0] tag_parity_q[CACHE_SETS],
    input logic [CACHE_WAYS-1:0] retired_0,
    input logic [CACHE_WAYS-1:0] retired_1,
    input logic scrub_line_retired,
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

  localparam int SET_BITS = $clog2(CACHE_SETS);
  localparam int WAY_BITS = $clog2(CACHE_WAYS);

  // Queued repairs stay within what the lookups in s1 and s2 and the scrub
  // check can add once new lookups and re-entries are held back
  localparam int REPAIR_BOUND = 6;

  typedef logic [SET_BITS-1:0] set_t;
  typedef logic [WAY_BITS-1:0] way_t;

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

  // The retired ways of both probed sets and of the scrub line come from
  // the way health, whose checker ties them to its flops
  retired_never_hits :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((retired_0 & way_hit_0) == '0) && ((retired_1 & way_hit_1) == '0));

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
    scrub_read |-> tag_valid_q[scrub_set][scrub_way] && !scrub_line_retired);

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

  install_not_retired :
  assert property (@(posedge clk) disable iff (!rst_n) install |-> !retired_0[install_way]);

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

endmodule

bind dmsn_cache dmsn_cache_parity_checker #(
    .REPAIRS(REPAIRS)
) u_cache_parity_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cache_init_done        (cache_init_done),
    .cache_tracker_ready    (cache_tracker_ready),
    .cache_compare_lane     (cache_compare_lane),
    .fill_free              (fill_free),
    .lane_miss              (lane_miss),
    .reentry_take           (reentry_take),
    .s1_retry_q             (s1_retry_q),
    .s1_valid_q             (s1_valid_q),
    .install                (install),
    .way_hit_0              (way_hit[0]),
    .way_hit_1              (way_hit[1]),
    .lookup_s1              (s1_op_q == OP_LOOKUP),
    .replay_s1              (replay_s1),
    .sweep_set_q            (sweep_set_q),
    .sweep_active_q         (sweep_active_q),
    .tag_q                  (tag_q),
    .tag_valid_q            (tag_valid_q),
    .tag_parity_q           (tag_parity_q),
    .retired_0              (set_retired[0]),
    .retired_1              (set_retired[1]),
    .scrub_line_retired     (scrub_line_retired),
    .lane_probe             (lane_probe),
    .lane_lookup            (lane_lookup),
    .probe_set_0            (probe_set[0]),
    .probe_set_1            (probe_set[1]),
    .way_bad_0              (way_bad[0]),
    .way_bad_1              (way_bad[1]),
    .invalidate_hit         (invalidate_s1 && hit[0]),
    .hit_way_0              (hit_way[0]),
    .install_way            (install_way),
    .invalidate_s1          (invalidate_s1),
    .s1_command_q           (s1_command_q),
    .s1_lookup_0            (s1_lookup_q[0]),
    .lane_retire            (lane_retire),
    .scrub_retire           (scrub_retire),
    .cache_regs_retired     (cache_regs_retired),
    .first_failed           (first_failed),
    .hard_failed            (hard_failed),
    .repair_count           (repair_count),
    .repair_push            (repair_push),
    .repair_push_lookup     (repair_push_lookup),
    .repair_lookup          (repair_lookup),
    .repair_invalidated     (repair_invalidated),
    .repair_retry           (repair_retry),
    .repair_invalidate_take (repair_invalidate_take),
    .retry_take             (retry_take),
    .scrub_enable           (regs_cache_scrub_enable && init_done_q),
    .scrub_read             (scrub_read),
    .scrub_set              (scrub_set),
    .scrub_way              (scrub_way),
    .scrub_tag_bad          (scrub_tag_bad),
    .scrub_data_bad         (scrub_data_bad),
    .scrub_invalidate       (scrub_invalidate),
    .scrub_check_set        (scrub_check_set),
    .scrub_check_way        (scrub_check_way),
    .scrub_pass             (scrub_pass),
    .cache_regs_parity_event(cache_regs_parity_event)
);
