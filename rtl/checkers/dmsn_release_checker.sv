// ============================================================================
// dmsn_release_checker.sv : release output, slot, tag and policed flag assertions
// ============================================================================

module dmsn_release_checker
  import dmsn_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic         [     BEAT_BITS-1:0] m_axis_tdata,
    input logic         [    BEAT_BYTES-1:0] m_axis_tkeep,
    input logic                              m_axis_tlast,
    input logic         [TUSER_OUT_BITS-1:0] m_axis_tuser,
    input logic                              m_axis_tvalid,
    input logic                              m_axis_tready,
    input logic                              tracker_release_valid,
    input slot_index_t                       tracker_release_slot,
    input logic                              tracker_release_mark,
    input logic                              tracker_release_last,
    input match_count_t                      tracker_release_count,
    input logic                              release_tracker_drain_valid,
    input logic         [               2:0] release_tracker_drain_pair,
    input logic                              release_collector_free,
    input logic                              ingress_release_start,
    input logic                              release_ingress_tag_free,
    input logic                              release_ingress_lines_free_valid,
    input logic                              collector_release_policed_valid,
    input tag_t                              collector_release_policed_tag,
    input logic                              collector_release_policed_flag,

    // Report built by egress
    input logic report_setup,
    input tag_t reorder_egress_report_tag,
    input logic report_policed
);

  localparam match_count_t CAP = MATCH_COUNT_BITS'(REPORT_CAP);

  logic report_beat;
  assign report_beat = m_axis_tuser[TUSER_OUT_BITS-1];

  // ==========================================================================
  // Output stream
  // ==========================================================================

  dmsn_handshake_checker #(
      .WIDTH(BEAT_BITS + BEAT_BYTES + 1 + TUSER_OUT_BITS)
  ) u_output (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_axis_tvalid),
      .ready  (m_axis_tready),
      .payload({m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser})
  );

  last_only_on_report :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && m_axis_tlast |-> report_beat);

  // Header count of every report
  logic report_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_open_q <= 1'b0;
    end else if (m_axis_tvalid && m_axis_tready && report_beat) begin
      report_open_q <= !m_axis_tlast;
    end
  end

  report_count_capped :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && report_beat && !report_open_q
        |-> m_axis_tdata[MATCH_COUNT_BITS-1:0] <= CAP);

  // ==========================================================================
  // Slot credits and retire order
  // ==========================================================================

  logic        [REORDER_ENTRIES-1:0] slot_written_q;
  slot_index_t                       retire_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_written_q <= '0;
      retire_slot_q  <= '0;
    end else begin
      if (tracker_release_valid) begin
        slot_written_q[tracker_release_slot] <= 1'b1;
      end
      if (release_collector_free) begin
        slot_written_q[retire_slot_q] <= 1'b0;
        retire_slot_q <= retire_slot_q + 1'b1;
      end
    end
  end

  slot_written_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    tracker_release_valid |-> !slot_written_q[tracker_release_slot]);

  retire_in_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_collector_free |-> slot_written_q[retire_slot_q]);

  // A bare mark carries no matches and always ends its packet
  mark_is_empty_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    tracker_release_valid && tracker_release_mark
        |-> tracker_release_last && tracker_release_count == '0);

  drain_pair_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_tracker_drain_valid |-> release_tracker_drain_pair != 3'd0);

  // ==========================================================================
  // Tags
  // ==========================================================================

  logic [TAGS-1:0] tag_live_q;
  tag_t            start_tag_q;
  tag_t            free_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_live_q  <= '0;
      start_tag_q <= '0;
      free_tag_q  <= '0;
    end else begin
      if (ingress_release_start) begin
        tag_live_q[start_tag_q] <= 1'b1;
        start_tag_q <= start_tag_q + 1'b1;
      end
      if (release_ingress_tag_free) begin
        tag_live_q[free_tag_q] <= 1'b0;
        free_tag_q <= free_tag_q + 1'b1;
      end
    end
  end

  tag_started_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_release_start |-> !tag_live_q[start_tag_q]);

  tag_freed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_ingress_tag_free |-> tag_live_q[free_tag_q]);

  lines_with_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_ingress_lines_free_valid == release_ingress_tag_free);

  // ==========================================================================
  // Policed flag
  // ==========================================================================

  logic [TAGS-1:0] policed_written_q;
  logic [TAGS-1:0] policed_expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      policed_written_q  <= '0;
      policed_expected_q <= '0;
    end else begin
      if (ingress_release_start) begin
        policed_written_q[start_tag_q]  <= 1'b0;
        policed_expected_q[start_tag_q] <= 1'b0;
      end
      if (collector_release_policed_valid) begin
        policed_written_q[collector_release_policed_tag]  <= 1'b1;
        policed_expected_q[collector_release_policed_tag] <= collector_release_policed_flag;
      end
    end
  end

  // The flag may come with the start itself, never before it or after the free
  logic policed_tag_starting;

  assign policed_tag_starting = ingress_release_start
                             && (collector_release_policed_tag == start_tag_q);

  policed_for_live_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    collector_release_policed_valid
        |-> tag_live_q[collector_release_policed_tag] || policed_tag_starting);

  policed_once_per_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    collector_release_policed_valid && !policed_tag_starting
        |-> !policed_written_q[collector_release_policed_tag]);

  // Every report reads the flag its packet was given after its tag was taken.
  // The setup is egress's done to the reorder buffer, which the egress
  // checker holds.
  report_reads_policed_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    report_setup |-> policed_written_q[reorder_egress_report_tag]
                     && report_policed == policed_expected_q[reorder_egress_report_tag]);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  localparam int HEADER_OVERFLOW = 8;
  localparam int HEADER_GAP = 9;
  localparam int HEADER_SCAN_ERROR = 10;
  localparam int HEADER_OVERSIZE = 11;
  localparam int HEADER_POLICED = 13;

  logic       report_sent;
  logic       header_beat;
  logic       in_report_q;
  logic [4:0] header_count;

  assign report_sent  = m_axis_tvalid && m_axis_tready && m_axis_tuser[TUSER_OUT_BITS-1];
  assign header_beat  = report_sent && !in_report_q;
  assign header_count = m_axis_tdata[4:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_report_q <= 1'b0;
    end else if (report_sent) begin
      in_report_q <= !m_axis_tlast;
    end
  end

  report_cap_overflow :
  cover property (@(posedge clk) disable iff (!rst_n)
    header_beat && (header_count == 5'(unsigned'(REPORT_CAP))) && m_axis_tdata[HEADER_OVERFLOW]);

  first_match_overflow :
  cover property (@(posedge clk) disable iff (!rst_n)
    header_beat && (header_count == 5'd1) && m_axis_tdata[HEADER_OVERFLOW]);

  report_gap :
  cover property (@(posedge clk) disable iff (!rst_n) header_beat && m_axis_tdata[HEADER_GAP]);

  report_scan_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    header_beat && m_axis_tdata[HEADER_SCAN_ERROR]);

  report_oversize :
  cover property (@(posedge clk) disable iff (!rst_n) header_beat && m_axis_tdata[HEADER_OVERSIZE]);

  report_policed_flag :
  cover property (@(posedge clk) disable iff (!rst_n) header_beat && m_axis_tdata[HEADER_POLICED]);

  output_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

endmodule

bind dmsn_release dmsn_release_checker u_release_checker (
    .clk                             (clk),
    .rst_n                           (rst_n),
    .m_axis_tdata                    (m_axis_tdata),
    .m_axis_tkeep                    (m_axis_tkeep),
    .m_axis_tlast                    (m_axis_tlast),
    .m_axis_tuser                    (m_axis_tuser),
    .m_axis_tvalid                   (m_axis_tvalid),
    .m_axis_tready                   (m_axis_tready),
    .tracker_release_valid           (tracker_release_valid),
    .tracker_release_slot            (tracker_release_write.slot),
    .tracker_release_mark            (tracker_release_write.mark),
    .tracker_release_last            (tracker_release_write.last),
    .tracker_release_count           (tracker_release_write.match_count),
    .release_tracker_drain_valid     (release_tracker_drain_valid),
    .release_tracker_drain_pair      (release_tracker_drain_pair),
    .release_collector_free          (release_collector_free),
    .ingress_release_start           (ingress_release_start),
    .release_ingress_tag_free        (release_ingress_tag_free),
    .release_ingress_lines_free_valid(release_ingress_lines_free_valid),
    .collector_release_policed_valid (collector_release_policed_valid),
    .collector_release_policed_tag   (collector_release_policed_tag),
    .collector_release_policed_flag  (collector_release_policed_flag),
    .report_setup                    (egress_reorder_report_done),
    .reorder_egress_report_tag       (reorder_egress_report_tag),
    .report_policed                  (release_egress_report_policed)
);
