// ============================================================================
// dmsn_ingress_checker.sv : ingress and flow context assertions
// ============================================================================

module dmsn_ingress_checker
  import dmsn_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic           [                BEAT_BITS-1:0] s_axis_tdata,
    input logic           [               BEAT_BYTES-1:0] s_axis_tkeep,
    input logic                                           s_axis_tlast,
    input logic           [            TUSER_IN_BITS-1:0] s_axis_tuser,
    input logic                                           s_axis_tvalid,
    input logic                                           s_axis_tready,
    input logic                                           init_done,
    input logic                                           in_packet_q,
    input logic           [                  LINE_BITS:0] free_lines_q,
    input logic           [$clog2(COLLECTOR_DEPTH+1)-1:0] credits_q,
    input logic           [                   TAG_BITS:0] free_tags_q,
    input logic           [                          7:0] debt_q,
    input logic                                           ingress_window_valid,
    input logic                                           ingress_window_last,
    input logic           [          BEAT_COUNT_BITS-1:0] ingress_window_count,
    input pos_t                                           ingress_window_offset,
    input logic                                           ingress_history_tail_valid,
    input line_t                                          ingress_history_tail_line,
    input logic                                           ingress_history_write_valid,
    input line_t                                          ingress_history_write_line,
    input logic                                           ingress_history_start_valid,
    input logic                                           ingress_history_end_valid,
    input logic                                           context_open_s2,
    input logic                                           context_commit_s3,
    input logic                                           context_commit_s4,
    input logic                                           release_ingress_lines_free_valid,
    input logic           [                  LINE_BITS:0] release_ingress_lines_free_count,
    input logic                                           ingress_window_first,
    input carry_t                                         ingress_window_carried,
    input counter_steps_t                                 ingress_counts
);

  localparam int PIPELINE_LATENCY = 4;

  typedef logic [LINE_BITS:0] line_count_t;
  typedef logic [$clog2(COLLECTOR_DEPTH+1)-1:0] credit_t;
  typedef logic [TAG_BITS:0] tag_count_t;
  typedef logic [BEAT_COUNT_BITS-1:0] count_t;

  localparam credit_t FULL_CREDITS = credit_t'(COLLECTOR_DEPTH);
  localparam tag_count_t ALL_TAGS = tag_count_t'(TAGS);
  localparam count_t FULL_COUNT = count_t'(BEAT_BYTES);
  localparam line_count_t ALL_LINES = line_count_t'(HISTORY_LINES);
  localparam line_count_t FIRST_BEAT_LINES = line_count_t'(2);
  localparam pos_t LARGEST_OFFSET = pos_t'(LARGEST_PACKET);

  logic accept;

  assign accept = s_axis_tvalid && s_axis_tready;

  // ==========================================================================
  // Input handshake
  // ==========================================================================

  dmsn_handshake_checker #(
      .WIDTH(BEAT_BITS + BEAT_BYTES + 1 + TUSER_IN_BITS)
  ) u_input_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axis_tvalid),
      .ready  (s_axis_tready),
      .payload({s_axis_tdata, s_axis_tkeep, s_axis_tlast, s_axis_tuser})
  );

  ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_axis_tready));

  ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |-> init_done);

  // ==========================================================================
  // Credits, lines, tags and rate match
  // ==========================================================================

  credits_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) credits_q <= FULL_CREDITS);

  accept_spends_credit :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> (credits_q != '0));

  lines_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_lines_q <= ALL_LINES);

  first_beat_has_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && !in_packet_q |-> (free_lines_q >= FIRST_BEAT_LINES));

  tags_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_tags_q <= ALL_TAGS);

  first_beat_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && !in_packet_q |-> (free_tags_q != '0));

  no_accept_in_debt :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> (debt_q == '0));

  // ==========================================================================
  // Front pipeline
  // ==========================================================================

  every_beat_goes_down :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> ##PIPELINE_LATENCY ingress_window_valid);

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_window_valid |-> ingress_window_count <= FULL_COUNT);

  partial_only_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_window_valid && !ingress_window_last
    |-> (ingress_window_count == '0)
        || (ingress_window_count == FULL_COUNT));

  offset_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_window_valid |-> ingress_window_offset <= LARGEST_OFFSET);

  // ==========================================================================
  // History writes stay inside live lines
  // ==========================================================================

  // Lines from the oldest unreleased one up to the span in use are live
  line_t       released_line_q;
  line_count_t lines_in_use;
  line_t       tail_distance;
  line_t       write_distance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_line_q <= '0;
    end else if (release_ingress_lines_free_valid) begin
      released_line_q <= released_line_q + line_t'(release_ingress_lines_free_count);
    end
  end

  assign lines_in_use   = ALL_LINES - free_lines_q;
  assign tail_distance  = ingress_history_tail_line - released_line_q;
  assign write_distance = ingress_history_write_line - released_line_q;

  tail_line_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_history_tail_valid |-> (line_count_t'(tail_distance) < lines_in_use));

  write_line_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_history_write_valid |-> (line_count_t'(write_distance) < lines_in_use));

  release_within_use :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_ingress_lines_free_valid |-> (release_ingress_lines_free_count <= lines_in_use));

  start_with_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_history_start_valid == ingress_history_tail_valid);

  end_with_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_history_end_valid == (ingress_window_valid && ingress_window_last));

  // ==========================================================================
  // Flow context forwarding distance
  // ==========================================================================

  // The rate match keeps a packet's commit at least HEADER_BEATS + 3 stages
  // ahead of the next first beat, which the forwarding relies on
  no_commit_at_stage_3 :
  assert property (@(posedge clk) disable iff (!rst_n) context_open_s2 |-> !context_commit_s3);

  no_commit_at_stage_4 :
  assert property (@(posedge clk) disable iff (!rst_n)
    context_open_s2 && (HEADER_BEATS > 1) |-> !context_commit_s4);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  tuser_in_t user;
  tuser_in_t first_user_q;

  assign user = tuser_in_t'(s_axis_tuser);

  always_ff @(posedge clk) begin
    if (accept && !in_packet_q) begin
      first_user_q <= user;
    end
  end

  sequence_gap :
  cover property (@(posedge clk) disable iff (!rst_n) ingress_counts[COUNT_SEQUENCE_GAPS] != '0);

  oversize_cut :
  cover property (@(posedge clk) disable iff (!rst_n) ingress_counts[COUNT_OVERSIZE] != '0);

  carried_bytes :
  cover property (@(posedge clk) disable iff (!rst_n)
    ingress_window_valid && ingress_window_first && (ingress_window_carried != '0));

  carried_bytes_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    ingress_window_valid && ingress_window_first
    && (ingress_window_carried == '1));

  empty_packet :
  cover property (@(posedge clk) disable iff (!rst_n)
    accept && !in_packet_q && s_axis_tlast && !s_axis_tkeep[0]);

  // Beat faults
  fault_keep_before_last :
  cover property (@(posedge clk) disable iff (!rst_n) accept && !s_axis_tlast && !(&s_axis_tkeep));

  fault_keep_hole :
  cover property (@(posedge clk) disable iff (!rst_n)
    accept && s_axis_tlast && (((s_axis_tkeep + 1'b1) & s_axis_tkeep) != '0));

  fault_sideband_changed :
  cover property (@(posedge clk) disable iff (!rst_n)
    accept && in_packet_q && (user.group_mask != first_user_q.group_mask
                              || user.stream != first_user_q.stream
                              || user.seq != first_user_q.seq
                              || user.flow != first_user_q.flow));

  fault_eos :
  cover property (@(posedge clk) disable iff (!rst_n) accept && (user.eos != s_axis_tlast));

  fault_flow_range :
  cover property (@(posedge clk) disable iff (!rst_n)
    accept && !in_packet_q && user.stream && (32'(user.flow) >= 32'(unsigned'(FLOWS))));

  // Input held back
  collector_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n)
    init_done && s_axis_tvalid && (credits_q == '0));

  tags_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n)
    init_done && s_axis_tvalid && !in_packet_q && (free_tags_q == '0));

  history_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    init_done && s_axis_tvalid && !in_packet_q && (free_lines_q < line_count_t'(2)));

  rate_match_hold :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && (debt_q != '0));

endmodule

bind dmsn_ingress dmsn_ingress_checker u_ingress_checker (
    .clk                             (clk),
    .rst_n                           (rst_n),
    .s_axis_tdata                    (s_axis_tdata),
    .s_axis_tkeep                    (s_axis_tkeep),
    .s_axis_tlast                    (s_axis_tlast),
    .s_axis_tuser                    (s_axis_tuser),
    .s_axis_tvalid                   (s_axis_tvalid),
    .s_axis_tready                   (s_axis_tready),
    .init_done                       (init_done),
    .in_packet_q                     (in_packet_q),
    .free_lines_q                    (free_lines_q),
    .credits_q                       (credits_q),
    .free_tags_q                     (free_tags_q),
    .debt_q                          (debt_q),
    .ingress_window_valid            (ingress_window_valid),
    .ingress_window_last             (ingress_window_beat.meta.last),
    .ingress_window_count            (ingress_window_beat.meta.count),
    .ingress_window_offset           (ingress_window_beat.meta.offset),
    .ingress_history_tail_valid      (ingress_history_tail_valid),
    .ingress_history_tail_line       (ingress_history_tail_line),
    .ingress_history_write_valid     (ingress_history_write_valid),
    .ingress_history_write_line      (ingress_history_write.line),
    .ingress_history_start_valid     (ingress_history_start_valid),
    .ingress_history_end_valid       (ingress_history_end_valid),
    .context_open_s2                 (u_flow_context.open_s2),
    .context_commit_s3               (u_flow_context.commit_valid_s3),
    .context_commit_s4               (u_flow_context.commit_valid_s4),
    .release_ingress_lines_free_valid(release_ingress_lines_free_valid),
    .release_ingress_lines_free_count(release_ingress_lines_free_count),
    .ingress_window_first            (ingress_window_beat.meta.first),
    .ingress_window_carried          (ingress_window_beat.meta.carried),
    .ingress_counts                  (ingress_counts)
);
