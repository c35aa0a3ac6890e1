// ============================================================================
// dmsn_release.sv : report and release unit
// ============================================================================

module dmsn_release
  import dmsn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Payload and reports out
    output logic [     BEAT_BITS-1:0] m_axis_tdata,
    output logic [    BEAT_BYTES-1:0] m_axis_tkeep,
    output logic                      m_axis_tlast,
    output logic [TUSER_OUT_BITS-1:0] m_axis_tuser,
    output logic                      m_axis_tvalid,
    input  logic                      m_axis_tready,

    // Reorder writes and match drain
    input  logic                 tracker_release_valid,
    input  reorder_write_t       tracker_release_write,
    output logic                 release_tracker_drain_valid,
    output entry_t               release_tracker_drain_entry,
    output logic           [2:0] release_tracker_drain_pair,
    input  sig_t           [1:0] tracker_release_drain_sig,
    output logic                 release_tracker_free_valid,
    output entry_t               release_tracker_free_entry,
    output logic                 release_collector_free,

    // Policing flag of every packet
    input logic collector_release_policed_valid,
    input tag_t collector_release_policed_tag,
    input logic collector_release_policed_flag,

    // Ingress progress
    input logic ingress_release_start,
    input logic ingress_release_beat_written,

    // History reads
    output tag_t                                release_history_info_tag,
    input  packet_entry_t                       history_release_info,
    output logic                                release_history_read_valid,
    output line_t                               release_history_read_line,
    output logic          [BEAT_INDEX_BITS-1:0] release_history_read_beat,
    input  beat_data_t                          history_release_read_data,

    // Release and rate match
    output logic                          release_ingress_tag_free,
    output logic                          release_ingress_lines_free_valid,
    output logic [           LINE_BITS:0] release_ingress_lines_free_count,
    output logic                          release_ingress_settle_valid,
    output tag_t                          release_ingress_settle_tag,
    output logic [REPORT_CHARGE_BITS-1:0] release_ingress_settle_beats,

    // Generations and counters
    input  gen_t           command_release_current_gen,
    output gen_t           release_regs_oldest_gen,
    output counter_steps_t release_counts
);

  logic                          reorder_egress_report_valid;
  match_count_t                  reorder_egress_report_count;
  logic                          reorder_egress_report_overflow;
  logic                          reorder_egress_report_scan_error;
  logic                          reorder_egress_report_raised;
  tag_t                          reorder_egress_report_tag;
  sig_t         [REPORT_CAP-1:0] reorder_egress_report_sig;
  pos_t         [REPORT_CAP-1:0] reorder_egress_report_end;
  logic                          egress_reorder_report_done;
  logic                          release_egress_report_policed;

  // ==========================================================================
  // Policed flag per tag
  // ==========================================================================

  // A tag's flag is cleared when the tag goes back to ingress, so a packet
  // that is never flagged reads zero. Tags are freed in allocation order.
  logic         [      TAGS-1:0] policed_q;
  tag_t                          free_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      policed_q  <= '0;
      free_tag_q <= '0;
    end else begin
      if (release_ingress_tag_free) begin
        policed_q[free_tag_q] <= 1'b0;
        free_tag_q            <= free_tag_q + 1'b1;
      end
      if (collector_release_policed_valid) begin
        policed_q[collector_release_policed_tag] <= collector_release_policed_flag;
      end
    end
  end

  assign release_egress_report_policed = policed_q[reorder_egress_report_tag];

  // ==========================================================================
  // Reorder buffer and report slots
  // ==========================================================================

  dmsn_reorder u_reorder (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .tracker_release_valid           (tracker_release_valid),
      .tracker_release_write           (tracker_release_write),
      .release_tracker_drain_valid     (release_tracker_drain_valid),
      .release_tracker_drain_entry     (release_tracker_drain_entry),
      .release_tracker_drain_pair      (release_tracker_drain_pair),
      .tracker_release_drain_sig       (tracker_release_drain_sig),
      .release_tracker_free_valid      (release_tracker_free_valid),
      .release_tracker_free_entry      (release_tracker_free_entry),
      .release_collector_free          (release_collector_free),
      .reorder_egress_report_valid     (reorder_egress_report_valid),
      .reorder_egress_report_count     (reorder_egress_report_count),
      .reorder_egress_report_overflow  (reorder_egress_report_overflow),
      .reorder_egress_report_scan_error(reorder_egress_report_scan_error),
      .reorder_egress_report_raised    (reorder_egress_report_raised),
      .reorder_egress_report_tag       (reorder_egress_report_tag),
      .reorder_egress_report_sig       (reorder_egress_report_sig),
      .reorder_egress_report_end       (reorder_egress_report_end),
      .egress_reorder_report_done      (egress_reorder_report_done)
  );

  // ==========================================================================
  // Egress
  // ==========================================================================

  dmsn_egress u_egress (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .m_axis_tdata                    (m_axis_tdata),
      .m_axis_tkeep                    (m_axis_tkeep),
      .m_axis_tlast                    (m_axis_tlast),
      .m_axis_tuser                    (m_axis_tuser),
      .m_axis_tvalid                   (m_axis_tvalid),
      .m_axis_tready                   (m_axis_tready),
      .ingress_release_start           (ingress_release_start),
      .ingress_release_beat_written    (ingress_release_beat_written),
      .release_history_info_tag        (release_history_info_tag),
      .history_release_info            (history_release_info),
      .release_history_read_valid      (release_history_read_valid),
      .release_history_read_line       (release_history_read_line),
      .release_history_read_beat       (release_history_read_beat),
      .history_release_read_data       (history_release_read_data),
      .release_ingress_tag_free        (release_ingress_tag_free),
      .release_ingress_lines_free_valid(release_ingress_lines_free_valid),
      .release_ingress_lines_free_count(release_ingress_lines_free_count),
      .release_ingress_settle_valid    (release_ingress_settle_valid),
      .release_ingress_settle_tag      (release_ingress_settle_tag),
      .release_ingress_settle_beats    (release_ingress_settle_beats),
      .command_release_current_gen     (command_release_current_gen),
      .release_regs_oldest_gen         (release_regs_oldest_gen),
      .release_counts                  (release_counts),
      .reorder_egress_report_valid     (reorder_egress_report_valid),
      .reorder_egress_report_count     (reorder_egress_report_count),
      .reorder_egress_report_overflow  (reorder_egress_report_overflow),
      .reorder_egress_report_scan_error(reorder_egress_report_scan_error),
      .reorder_egress_report_raised    (reorder_egress_report_raised),
      .reorder_egress_report_tag       (reorder_egress_report_tag),
      .reorder_egress_report_sig       (reorder_egress_report_sig),
      .reorder_egress_report_end       (reorder_egress_report_end),
      .release_egress_report_policed   (release_egress_report_policed),
      .egress_reorder_report_done      (egress_reorder_report_done)
  );

endmodule
