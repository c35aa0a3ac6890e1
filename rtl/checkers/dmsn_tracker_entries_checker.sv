// ============================================================================
// dmsn_tracker_entries_checker.sv : tracker entry states and immediate writes
// ============================================================================

module dmsn_tracker_entries_checker
  import dmsn_pkg::*;
#(
    parameter int DONE_BOUND   = 4 * TRACKER_ENTRIES + 64,
    parameter int ACTIVE_BOUND = 20000
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic            [TRACKER_ENTRIES-1:0][1:0] state_q,
    input logic                                       row_allocate,
    input entry_t                                     allocate_entry_q,
    input logic                                       row_update,
    input entry_t                                     row_entry,
    input logic                                       pick,
    input entry_t                                     pick_entry,
    input compare_result_t [                1:0]      compare_tracker_result,
    input logic                                       release_tracker_drain_valid,
    input entry_t                                     release_tracker_drain_entry,
    input logic                                       release_tracker_free_valid,
    input entry_t                                     release_tracker_free_entry,
    input logic                                       immediate_push,
    input logic                                       immediate_room
);

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] ACTIVE = 2'd1;
  localparam logic [1:0] DONE = 2'd2;
  localparam logic [1:0] DRAIN = 2'd3;

  // ==========================================================================
  // Entry allocation and free
  // ==========================================================================

  allocate_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_allocate |-> state_q[allocate_entry_q] == FREE);

  update_active_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_update && !row_allocate |-> state_q[row_entry] == ACTIVE);

  pick_done_entry :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> state_q[pick_entry] == DONE);

  free_draining_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_tracker_free_valid |-> state_q[release_tracker_free_entry] == DRAIN);

  drain_draining_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_tracker_drain_valid |-> state_q[release_tracker_drain_entry] == DRAIN);

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    result_active_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      compare_tracker_result[lane].valid
      |-> state_q[compare_tracker_result[lane].entry] == ACTIVE);
  end

  immediate_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) immediate_push |-> immediate_room);

  // ==========================================================================
  // Bounded liveness
  // ==========================================================================

  for (genvar e = 0; e < TRACKER_ENTRIES; e++) begin : g_entry
    done_written :
    assert property (@(posedge clk) disable iff (!rst_n)
      (state_q[e] == DONE) |-> ##[0:DONE_BOUND] (state_q[e] != DONE));

    active_finished :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        state_q[e] == ACTIVE
    ) |-> ##[0:ACTIVE_BOUND] (state_q[e] != ACTIVE));
  end

endmodule

bind dmsn_tracker_entries dmsn_tracker_entries_checker u_tracker_entries_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .state_q                    (state_q),
    .row_allocate               (row_allocate),
    .allocate_entry_q           (allocate_entry_q),
    .row_update                 (row_update),
    .row_entry                  (row_entry),
    .pick                       (pick),
    .pick_entry                 (pick_entry),
    .compare_tracker_result     (compare_tracker_result),
    .release_tracker_drain_valid(release_tracker_drain_valid),
    .release_tracker_drain_entry(release_tracker_drain_entry),
    .release_tracker_free_valid (release_tracker_free_valid),
    .release_tracker_free_entry (release_tracker_free_entry),
    .immediate_push             (immediate_queue),
    .immediate_room             (immediate_room)
);
