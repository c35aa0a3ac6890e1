// ============================================================================
// dmsn_tracker_checker.sv : tracker handshake, queue and reorder slot assertions
// ============================================================================

module dmsn_tracker_checker
  import dmsn_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            tracker_init_done,
    input logic                                            collector_tracker_valid,
    input candidate_t                                      collector_tracker_candidate,
    input logic                                            tracker_collector_ready,
    input logic                                            command_tracker_valid,
    input bucket_request_t                                 command_tracker_request,
    input logic                                            tracker_command_ready,
    input logic                                            tracker_command_read_valid,
    input logic            [                          1:0] tracker_cache_valid,
    input lookup_t         [                          1:0] tracker_cache_lookup,
    input logic                                            cache_tracker_ready,
    input logic                                            tracker_release_valid,
    input slot_index_t                                     tracker_release_slot,
    input logic                                            tracker_release_mark,
    input logic                                            tracker_release_last,
    input logic                                            walk_push,
    input logic                                            walk_room,
    input logic            [$clog2(TRACKER_ENTRIES+1)-1:0] walk_count,
    input logic                                            issue_push,
    input logic                                            issue_room,
    input logic                                            table_read_enable,
    input logic                                            table_write_enable,
    input logic                                            entries_all_busy,
    input compare_result_t [                          1:0] compare_tracker_result,
    input logic                                            release_tracker_drain_valid,
    input logic                                            row_valid_s1,
    input logic            [                    SLOTS-1:0] agree_s1,
    input bucket_row_t                                     table_read_data,
    input logic                                            chain_error
);

  localparam logic [$clog2(
TRACKER_ENTRIES+1
)-1:0] WALK_LIMIT = ($clog2(
      TRACKER_ENTRIES + 1
  ))'(unsigned'(TRACKER_ENTRIES));

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  dmsn_handshake_checker #(
      .WIDTH($bits(candidate_t))
  ) u_collector_handshake (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (collector_tracker_valid),
      .ready  (tracker_collector_ready),
      .payload(collector_tracker_candidate)
  );

  dmsn_handshake_checker #(
      .WIDTH($bits(bucket_request_t))
  ) u_command_handshake (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (command_tracker_valid),
      .ready  (tracker_command_ready),
      .payload(command_tracker_request)
  );

  lookup_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tracker_cache_valid != '0) && !cache_tracker_ready
    |=> $stable(
      tracker_cache_valid
  ) && $stable(
      tracker_cache_lookup
  ));

  // ==========================================================================
  // Lane pairing
  // ==========================================================================

  lane_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    tracker_cache_valid[1] |-> tracker_cache_valid[0]);

  lane_one_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
    tracker_cache_valid[1]
    |-> (tracker_cache_lookup[1].entry == tracker_cache_lookup[0].entry)
        && (tracker_cache_lookup[1].tag == tracker_cache_lookup[0].tag)
        && (tracker_cache_lookup[1].end_pos == tracker_cache_lookup[0].end_pos)
        && (tracker_cache_lookup[1].class_index == tracker_cache_lookup[0].class_index));

  // ==========================================================================
  // Initialization and the bucket table port
  // ==========================================================================

  idle_during_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
    !tracker_init_done |-> !tracker_collector_ready && !tracker_command_ready
                           && !table_read_enable);

  sweep_writes :
  assert property (@(posedge clk) disable iff (!rst_n) !tracker_init_done |-> table_write_enable);

  read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_tracker_valid && tracker_command_ready && !command_tracker_request.write
    |=> tracker_command_read_valid);

  read_requested :
  assert property (@(posedge clk) disable iff (!rst_n) tracker_command_read_valid |-> $past(
      command_tracker_valid && tracker_command_ready && !command_tracker_request.write
  ));

  // ==========================================================================
  // Queues
  // ==========================================================================

  walk_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) walk_push |-> walk_room);

  // Each entry waits for at most one extension row
  walk_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) walk_count <= WALK_LIMIT);

  issue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) issue_push |-> issue_room);

  // ==========================================================================
  // Reorder slots
  // ==========================================================================

  // A slot is armed when its item is accepted and written exactly once after
  logic [REORDER_ENTRIES-1:0] slot_armed_q;
  logic [REORDER_ENTRIES-1:0] slot_mark_q;
  logic [REORDER_ENTRIES-1:0] slot_last_q;
  logic                       accept;

  assign accept = collector_tracker_valid && tracker_collector_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_armed_q <= '0;
    end else begin
      if (tracker_release_valid) begin
        slot_armed_q[tracker_release_slot] <= 1'b0;
      end
      if (accept) begin
        slot_armed_q[collector_tracker_candidate.slot] <= 1'b1;
      end
    end
  end

  slot_reused_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> !slot_armed_q[collector_tracker_candidate.slot]
               || (tracker_release_valid
                   && (tracker_release_slot == collector_tracker_candidate.slot)));

  slot_written_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    tracker_release_valid |-> slot_armed_q[tracker_release_slot]);

  // Packet end flags
  always_ff @(posedge clk) begin
    if (accept) begin
      slot_mark_q[collector_tracker_candidate.slot] <= collector_tracker_candidate.mark;
      slot_last_q[collector_tracker_candidate.slot] <= collector_tracker_candidate.last;
    end
  end

  slot_end_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    tracker_release_valid |-> tracker_release_mark == slot_mark_q[tracker_release_slot]
                              && tracker_release_last == slot_last_q[tracker_release_slot]);

  mark_is_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && collector_tracker_candidate.mark |-> collector_tracker_candidate.last);

  // ==========================================================================
  // Compare results
  // ==========================================================================

  // The entry states that the results name are checked in the entries
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    result_match_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
      compare_tracker_result[lane].valid
      |-> !(compare_tracker_result[lane].match && compare_tracker_result[lane].error));
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  logic [SLOTS-1:0] slot_nocase;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_nocase[s] = table_read_data.slot[s].nocase;
    end
  end

  tracker_full :
  cover property (@(posedge clk) disable iff (!rst_n) collector_tracker_valid && entries_all_busy);

  extension_walk :
  cover property (@(posedge clk) disable iff (!rst_n) walk_push);

  chain_limit_error :
  cover property (@(posedge clk) disable iff (!rst_n) chain_error);

  case_pair_fetched :
  cover property (@(posedge clk) disable iff (!rst_n)
    row_valid_s1 && ((agree_s1 & slot_nocase) != '0) && ((agree_s1 & ~slot_nocase) != '0));

  two_lane_lookup :
  cover property (@(posedge clk) disable iff (!rst_n)
    (tracker_cache_valid == 2'b11) && cache_tracker_ready);

  match_drain :
  cover property (@(posedge clk) disable iff (!rst_n) release_tracker_drain_valid);

  row_write_meets_lookup :
  cover property (@(posedge clk) disable iff (!rst_n)
    command_tracker_valid && command_tracker_request.write && collector_tracker_valid);

endmodule

bind dmsn_tracker dmsn_tracker_checker u_tracker_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .tracker_init_done          (tracker_init_done),
    .collector_tracker_valid    (collector_tracker_valid),
    .collector_tracker_candidate(collector_tracker_candidate),
    .tracker_collector_ready    (tracker_collector_ready),
    .command_tracker_valid      (command_tracker_valid),
    .command_tracker_request    (command_tracker_request),
    .tracker_command_ready      (tracker_command_ready),
    .tracker_command_read_valid (tracker_command_read_valid),
    .tracker_cache_valid        (tracker_cache_valid),
    .tracker_cache_lookup       (tracker_cache_lookup),
    .cache_tracker_ready        (cache_tracker_ready),
    .tracker_release_valid      (tracker_release_valid),
    .tracker_release_slot       (tracker_release_write.slot),
    .tracker_release_mark       (tracker_release_write.mark),
    .tracker_release_last       (tracker_release_write.last),
    .walk_push                  (walk_push),
    .walk_room                  (walk_room),
    .walk_count                 (walk_count),
    .issue_push                 (issue_enqueue),
    .issue_room                 (issue_room),
    .table_read_enable          (table_read_enable),
    .table_write_enable         (table_write_enable),
    .entries_all_busy           (entries_tracker_all_busy),
    .compare_tracker_result     (compare_tracker_result),
    .release_tracker_drain_valid(release_tracker_drain_valid),
    .row_valid_s1               (row_valid_s1),
    .agree_s1                   (agree_s1),
    .table_read_data            (table_read_data),
    .chain_error                (row_valid_s2 && chain_error_s2 && !mark_s2)
);

