// ============================================================================
// dmsn_reorder_checker.sv : reorder buffer head and report slot assertions
// ============================================================================

module dmsn_reorder_checker
  import dmsn_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               head_pop,
    input slot_index_t        head_slot,
    input logic               prefetch_push,
    input logic               prefetch_push_ready,
    input logic         [1:0] report_closed_q,
    input logic         [1:0] report_ready_q,
    input match_count_t [1:0] report_count_q,
    input logic               update_valid,
    input logic               retire_report_q,
    input logic               update_report_q,
    input logic               report_reopen
);

  localparam match_count_t CAP = MATCH_COUNT_BITS'(REPORT_CAP);

  slot_index_t expected_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_slot_q <= '0;
    end else if (head_pop) begin
      expected_slot_q <= expected_slot_q + 1'b1;
    end
  end

  head_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_slot == expected_slot_q);

  prefetch_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_push |-> prefetch_push_ready);

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    count_capped :
    assert property (@(posedge clk) disable iff (!rst_n) report_count_q[slot] <= CAP);

    ready_means_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
      report_ready_q[slot] |-> report_closed_q[slot]);
  end

  update_into_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid |-> !report_ready_q[update_report_q]);

  retire_into_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    report_closed_q[retire_report_q] && !report_reopen |-> !head_pop);

endmodule

bind dmsn_reorder dmsn_reorder_checker u_reorder_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .head_pop           (head_pop),
    .head_slot          (head.slot),
    .prefetch_push      (prefetch_push),
    .prefetch_push_ready(prefetch_push_ready),
    .report_closed_q    (report_closed_q),
    .report_ready_q     (report_ready_q),
    .report_count_q     (report_count_q),
    .update_valid       (update_valid),
    .retire_report_q    (retire_report_q),
    .update_report_q    (update_report_q),
    .report_reopen      (report_reopen)
);
