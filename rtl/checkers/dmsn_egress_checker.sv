// ============================================================================
// dmsn_egress_checker.sv : egress queues, reports and tag free assertions
// ============================================================================

module dmsn_egress_checker
  import dmsn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic m_axis_tvalid,
    input logic m_axis_tlast,
    input logic out_push_valid,
    input logic out_push_ready,
    input logic report_finish,
    input logic sent_push_ready,
    input logic tag_free,
    input logic sent_valid,
    input logic report_setup,
    input logic egress_reorder_report_done,
    input tag_t head_tag_q,
    input tag_t reorder_egress_report_tag,
    input logic report_policed,
    input logic header_policed,
    input logic out_nonempty,
    input logic sent_nonempty
);

  out_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) out_push_valid |-> out_push_ready);

  sent_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) report_finish |-> sent_push_ready);

  free_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) tag_free |-> sent_valid);

  report_for_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    report_setup |-> reorder_egress_report_tag == head_tag_q);

  // The release checker takes the done to the reorder buffer as the setup
  report_done_at_setup :
  assert property (@(posedge clk) disable iff (!rst_n) egress_reorder_report_done == report_setup);

  header_carries_policed :
  assert property (@(posedge clk) disable iff (!rst_n) report_setup |=> header_policed == $past(
      report_policed
  ));

  // Output queue
  valid_from_queue :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid == out_nonempty);

  last_has_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && m_axis_tlast |-> sent_nonempty);

endmodule

bind dmsn_egress dmsn_egress_checker u_egress_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .m_axis_tvalid             (m_axis_tvalid),
    .m_axis_tlast              (m_axis_tlast),
    .out_push_valid            (pipe_valid_q[HISTORY_BEAT_LATENCY]),
    .out_push_ready            (out_push_ready),
    .report_finish             (report_finish),
    .sent_push_ready           (sent_push_ready),
    .tag_free                  (tag_free),
    .sent_valid                (sent_valid),
    .report_setup              (report_setup),
    .egress_reorder_report_done(egress_reorder_report_done),
    .head_tag_q                (head_tag_q),
    .reorder_egress_report_tag (reorder_egress_report_tag),
    .report_policed            (release_egress_report_policed),
    .header_policed            (header_q[13]),
    .out_nonempty              (out_count != '0),
    .sent_nonempty             (sent_count != '0)
);
