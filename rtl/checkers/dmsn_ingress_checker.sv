// ============================================================================
// dmsn_ingress_checker.sv : ingress acceptance, pipeline and history assertions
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
    input logic                                           regs_ingress_scan_enable,
    input logic                                           regs_ingress_reassembly_enable,
    input seq_t                                           regs_ingress_hold_window,
    input logic                                           ready_q,
    input logic                                           in_packet_q,
    input logic                                           packet_released_q,
    input logic           [                  LINE_BITS:0] free_lines_q,
    input logic           [$clog2(COLLECTOR_DEPTH+1)-1:0] credits_q,
    input logic           [                   TAG_BITS:0] free_tags_q,
    input logic                                           within_allowance,
    input logic           [       $clog2(HOLD_GAP+1)-1:0] gap_q,
    input logic                                           in_last,
    input logic                                           collector_ingress_lower,
    input logic                                           release_ingress_settle_valid,
    input tag_t                                           next_tag_q,
    input line_t                                          next_line_q,
    input logic                                           ingress_window_valid,
    input logic                                           ingress_window_last,
    input logic           [          BEAT_COUNT_BITS-1:0] ingress_window_count,
    input pos_t                                           ingress_window_offset,
    input logic                                           ingress_history_tail_valid,
    input line_t                                          ingress_history_tail_line,
    input logic                                           ingress_history_write_valid,
    input line_t                                          ingress_history_write_line,
    input logic           [          BEAT_INDEX_BITS-1:0] ingress_history_write_beat,
    input logic                                           ingress_history_start_valid,
    input tag_t                                           ingress_history_start_tag,
    input logic                                           ingress_history_end_valid,
    input logic                                           release_ingress_lines_free_valid,
    input logic           [                  LINE_BITS:0] release_ingress_lines_free_count,
    input logic                                           release_ingress_tag_free,
    input logic           [                          1:0] collector_ingress_credit,
    input logic                                           ingress_window_first,
    input carry_t                                         ingress_window_carried,
    input counter_steps_t                                 ingress_counts,

    // Pipeline state
    input logic            valid_s1,
    input logic            valid_s2,
    input logic            valid_s3,
    input logic            valid_s4,
    input logic            first_s1,
    input logic            first_s2,
    input logic            first_s3,
    input logic            released_s1,
    input logic      [1:0] lines_used_s1,
    input logic      [1:0] lines_used_s2,
    input logic      [1:0] lines_used_s3,
    input logic            divert_s3,
    input logic            divert_s4,
    input tuser_in_t       user_s4,
    input logic            reassembly_s3,

    // Decision wait
    input logic lookup_s2,
    input logic reassembly_ingress_holding_s2,

    // Hold requests and release
    input logic             ingress_reassembly_hold_valid,
    input logic             release_pending,
    input logic             decision_wait_q,
    input logic             reassembly_ingress_release_valid,
    input logic             ingress_reassembly_release_ready,
    input logic             ingress_reassembly_release_valid,
    input release_request_t ingress_reassembly_release,

    // Stage 1 fields copied by the flow context checker
    input logic [SEQ_BITS-1:0] seq_s1,
    input logic                release_last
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

  logic accept_port;
  logic accept_release;
  logic accept;

  assign accept_port = s_axis_tvalid && s_axis_tready;
  assign accept_release = reassembly_ingress_release_valid && ingress_reassembly_release_ready;
  assign accept = accept_port || accept_release;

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

  one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(accept_port && accept_release));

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

  no_accept_over_allowance :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> within_allowance && (gap_q == '0));

  packet_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && in_last |=> !accept [* PACKET_GAP]);

  hold_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && in_last && regs_ingress_reassembly_enable |=> !accept [* HOLD_GAP]);

  // ==========================================================================
  // Reassembly class and spacing
  // ==========================================================================

  // Enable of the cycle that accepted each beat, carried with the beat
  logic class_s1;
  logic class_s2;
  logic class_s3;

  always_ff @(posedge clk) begin
    if (accept) begin
      class_s1 <= regs_ingress_reassembly_enable;
    end
    if (valid_s1) begin
      class_s2 <= class_s1;
    end
    if (valid_s2) begin
      class_s3 <= class_s2;
    end
  end

  class_from_acceptance :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s3 && first_s3 |-> reassembly_s3 == class_s3);

  // The hole entry that a segment classed with reassembly on may create at
  // stage 3 must be seen by the next segment's lookup at stage 1. For a
  // one-beat segment this is the hold gap after its last beat.
  hold_gap_follows_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && !in_packet_q && regs_ingress_reassembly_enable
    |=> !(accept && !in_packet_q) [* HOLD_GAP]);

  // A hold, join or refusal leaves an entry that holds until a flush of it is
  // pending, which can be a few cycles after reassembly is turned off, and
  // the hold gap must last that long
  logic hold_unflushed_q;
  logic hold_unflushed;

  assign hold_unflushed = ingress_reassembly_hold_valid || (hold_unflushed_q && !release_pending);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_unflushed_q <= 1'b0;
    end else begin
      hold_unflushed_q <= hold_unflushed;
    end
  end

  hold_gap_until_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && in_last && hold_unflushed |=> !accept [* HOLD_GAP]);

  // ==========================================================================
  // Reservations: every reserve at acceptance ends exactly once at stage 3
  // ==========================================================================

  // What stage 3 assigned and the release has not yet freed
  line_count_t lines_assigned_q;
  tag_count_t  tags_assigned_q;
  credit_t     credits_out_q;
  logic        assigned_s3;
  line_count_t lines_in_flight;
  line_count_t lines_freed;
  tag_count_t  tags_in_flight;
  credit_t     credits_in_flight;

  assign assigned_s3 = valid_s3 && !divert_s3;
  assign lines_in_flight = (valid_s1 ? line_count_t'(lines_used_s1) : '0)
                         + (valid_s2 ? line_count_t'(lines_used_s2) : '0)
                         + (valid_s3 ? line_count_t'(lines_used_s3) : '0);
  assign tags_in_flight = tag_count_t'(valid_s1 && first_s1) + tag_count_t'(valid_s2 && first_s2)
                        + tag_count_t'(valid_s3 && first_s3);
  assign lines_freed = release_ingress_lines_free_valid ? release_ingress_lines_free_count : '0;
  assign credits_in_flight = credit_t'(valid_s1) + credit_t'(valid_s2) + credit_t'(valid_s3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_assigned_q <= '0;
      tags_assigned_q  <= '0;
      credits_out_q    <= '0;
    end else begin
      lines_assigned_q <= lines_assigned_q
                        + (assigned_s3 ? line_count_t'(lines_used_s3) : '0)
                        - lines_freed;
      tags_assigned_q <= tags_assigned_q + tag_count_t'(assigned_s3 && first_s3)
                       - tag_count_t'(release_ingress_tag_free);
      credits_out_q <= credits_out_q + credit_t'(assigned_s3) - credit_t'(collector_ingress_credit);
    end
  end

  lines_refunded_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_lines_q + lines_in_flight + lines_assigned_q == ALL_LINES);

  tags_refunded_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_tags_q + tags_in_flight + tags_assigned_q == ALL_TAGS);

  credits_refunded_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    credits_q + credits_in_flight + credits_out_q == FULL_CREDITS);

  // ==========================================================================
  // Front pipeline
  // ==========================================================================

  every_beat_decided :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##PIPELINE_LATENCY valid_s4);

  diverted_beats_not_scanned :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_window_valid == (valid_s4 && !divert_s4));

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
  // Tags and lines: none for a diverted beat, no gap after one
  // ==========================================================================

  no_tag_for_diverted :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 && divert_s3 |=> $stable(
      next_tag_q
  ) && $stable(
      next_line_q
  ));

  // Scanned packets take consecutive tags, and lines in order with none skipped
  tag_t  expected_tag_q;
  line_t expected_line_q;
  line_t line_after_tail;
  logic  opens_payload_line;

  assign line_after_tail = ingress_history_tail_valid ? ingress_history_tail_line + 1'b1
                                                      : expected_line_q;
  assign opens_payload_line = ingress_history_write_valid && (ingress_history_write_beat == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_tag_q  <= '0;
      expected_line_q <= '0;
    end else begin
      if (ingress_history_start_valid) begin
        expected_tag_q <= ingress_history_start_tag + 1'b1;
      end
      expected_line_q <= opens_payload_line ? line_after_tail + 1'b1 : line_after_tail;
    end
  end

  tags_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_history_start_valid |-> ingress_history_start_tag == expected_tag_q);

  tail_lines_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_history_tail_valid |-> ingress_history_tail_line == expected_line_q);

  payload_lines_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    opens_payload_line |-> ingress_history_write_line == line_after_tail);

  // ==========================================================================
  // Stage copies read by the flow context and top-level checkers
  // ==========================================================================

  // The flow context checker follows stages 3 and 4 through a copy made from
  // the stage 1 nets, so the copy must match the stages here
  logic                copy_valid_s3;
  logic                copy_first_s3;
  logic                copy_valid_s4;
  logic                copy_divert_s4;
  logic [SEQ_BITS-1:0] copy_seq_s4;

  dmsn_ingress_stage_copy u_stages (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid_s1 (valid_s1),
      .first_s1 (first_s1),
      .seq_s1   (seq_s1),
      .divert_s3(divert_s3),
      .valid_s3 (copy_valid_s3),
      .first_s3 (copy_first_s3),
      .valid_s4 (copy_valid_s4),
      .divert_s4(copy_divert_s4),
      .seq_s4   (copy_seq_s4)
  );

  stage_copy_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_valid_s3 == valid_s3 && copy_valid_s4 == valid_s4
    && (!valid_s3 || copy_first_s3 == first_s3)
    && (!valid_s4 || (copy_seq_s4 == user_s4.seq && copy_divert_s4 == divert_s4)));

  // The top-level checker follows the packet in progress from the port and
  // release handshakes
  logic packet_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_open_q <= 1'b0;
    end else if (accept_port) begin
      packet_open_q <= !s_axis_tlast;
    end else if (accept_release) begin
      packet_open_q <= !release_last;
    end
  end

  in_packet_from_handshakes :
  assert property (@(posedge clk) disable iff (!rst_n) in_packet_q == packet_open_q);

  // ==========================================================================
  // Release requests hold the port input
  // ==========================================================================

  // From the cycle after a release request until its beats start or the
  // pending input drops, no port first beat is accepted. The decision wait
  // covers the cycles before the request.
  logic release_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_wait_q <= 1'b0;
    end else if (ingress_reassembly_release_valid) begin
      release_wait_q <= 1'b1;
    end else if (accept_release || !release_pending) begin
      release_wait_q <= 1'b0;
    end
  end

  release_follows_trigger :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_wait_q |-> !(accept_port && !in_packet_q));

  // ==========================================================================
  // Input waits only while a release is pending
  // ==========================================================================

  logic base_ready;

  assign base_ready = ready_q && init_done && (credits_q != '0)
                    && within_allowance && (gap_q == '0)
                    && regs_ingress_scan_enable && (free_lines_q >= FIRST_BEAT_LINES)
                    && (free_tags_q != '0);

  input_waits_only_for_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    !in_packet_q && base_ready && !release_pending && !reassembly_ingress_release_valid
    && !decision_wait_q |-> s_axis_tready);

  // Only a segment whose flow holds segments sets the decision wait
  decision_wait_only_for_holding :
  assert property (@(posedge clk) disable iff (!rst_n)
    !decision_wait_q && !(lookup_s2 && reassembly_ingress_holding_s2) |=> !decision_wait_q);

  no_input_before_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
    decision_wait_q |-> !(accept_port && !in_packet_q));

  input_waits_for_decision :
  cover property (@(posedge clk) disable iff (!rst_n)
    decision_wait_q && s_axis_tvalid && !in_packet_q);

  input_held_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    !in_packet_q && release_pending |-> !s_axis_tready);

  input_held_in_released_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_packet_q && packet_released_q |-> !s_axis_tready);

  released_beats_only_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_reassembly_release_ready |-> !in_packet_q || packet_released_q);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  tuser_in_t user;
  tuser_in_t first_user_q;

  assign user = tuser_in_t'(s_axis_tuser);

  always_ff @(posedge clk) begin
    if (accept_port && !in_packet_q) begin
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
    accept_port && !in_packet_q && s_axis_tlast && !s_axis_tkeep[0]);

  // Beat faults
  fault_keep_before_last :
  cover property (@(posedge clk) disable iff (!rst_n)
    accept_port && !s_axis_tlast && !(&s_axis_tkeep));

  fault_keep_hole :
  cover property (@(posedge clk) disable iff (!rst_n)
    accept_port && s_axis_tlast && (((s_axis_tkeep + 1'b1) & s_axis_tkeep) != '0));

  fault_sideband_changed :
  cover property (@(posedge clk) disable iff (!rst_n)
    accept_port && in_packet_q && (user.group_mask != first_user_q.group_mask
                                   || user.stream != first_user_q.stream
                                   || user.seq != first_user_q.seq
                                   || user.flow != first_user_q.flow));

  fault_eos :
  cover property (@(posedge clk) disable iff (!rst_n) accept_port && (user.eos != s_axis_tlast));

  fault_flow_range :
  cover property (@(posedge clk) disable iff (!rst_n)
    accept_port && !in_packet_q && user.stream && (32'(user.flow) >= 32'(unsigned'(FLOWS))));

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
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && !in_packet_q && !within_allowance);

  rate_match_lowered :
  cover property (@(posedge clk) disable iff (!rst_n) collector_ingress_lower);

  rate_match_settled :
  cover property (@(posedge clk) disable iff (!rst_n) release_ingress_settle_valid);

  rate_match_settle_meets_lower :
  cover property (@(posedge clk) disable iff (!rst_n)
    collector_ingress_lower && release_ingress_settle_valid);

  // Release requests
  cover_ingress_fill_request :
  cover property (@(posedge clk) disable iff (!rst_n)
    ingress_reassembly_release_valid && ingress_reassembly_release.fill);

  cover_ingress_flush_request :
  cover property (@(posedge clk) disable iff (!rst_n)
    ingress_reassembly_release_valid && !ingress_reassembly_release.fill);

  cover_ingress_released_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) accept_release && !in_packet_q);

  cover_ingress_input_waiting_for_release :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && !in_packet_q && base_ready && release_pending);

endmodule

bind dmsn_ingress dmsn_ingress_checker u_ingress_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tdata(s_axis_tdata),
    .s_axis_tkeep(s_axis_tkeep),
    .s_axis_tlast(s_axis_tlast),
    .s_axis_tuser(s_axis_tuser),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .init_done(init_done),
    .regs_ingress_scan_enable(regs_ingress_scan_enable),
    .regs_ingress_reassembly_enable(regs_ingress_reassembly_enable),
    .regs_ingress_hold_window(regs_ingress_hold_window),
    .ready_q(ready_q),
    .in_packet_q(in_packet_q),
    .packet_released_q(packet_released_q),
    .free_lines_q(free_lines_q),
    .credits_q(credits_q),
    .free_tags_q(free_tags_q),
    .within_allowance(within_allowance),
    .gap_q(gap_q),
    .in_last(in_last),
    .collector_ingress_lower(collector_ingress_lower),
    .release_ingress_settle_valid(release_ingress_settle_valid),
    .next_tag_q(next_tag_q),
    .next_line_q(next_line_q),
    .ingress_window_valid(ingress_window_valid),
    .ingress_window_last(ingress_window_beat.meta.last),
    .ingress_window_count(ingress_window_beat.meta.count),
    .ingress_window_offset(ingress_window_beat.meta.offset),
    .ingress_history_tail_valid(ingress_history_tail_valid),
    .ingress_history_tail_line(ingress_history_tail_line),
    .ingress_history_write_valid(ingress_history_write_valid),
    .ingress_history_write_line(ingress_history_write.line),
    .ingress_history_write_beat(ingress_history_write.beat),
    .ingress_history_start_valid(ingress_history_start_valid),
    .ingress_history_start_tag(ingress_history_start_tag),
    .ingress_history_end_valid(ingress_history_end_valid),
    .release_ingress_lines_free_valid(release_ingress_lines_free_valid),
    .release_ingress_lines_free_count(release_ingress_lines_free_count),
    .release_ingress_tag_free(release_ingress_tag_free),
    .collector_ingress_credit(collector_ingress_credit),
    .ingress_window_first(ingress_window_beat.meta.first),
    .ingress_window_carried(ingress_window_beat.meta.carried),
    .ingress_counts(ingress_counts),
    .valid_s1(valid_s1),
    .valid_s2(valid_s2),
    .valid_s3(valid_s3),
    .valid_s4(valid_s4),
    .first_s1(beat_s1.first),
    .first_s2(beat_s2.first),
    .first_s3(beat_s3.first),
    .released_s1(beat_s1.released),
    .lines_used_s1(beat_s1.lines_used),
    .lines_used_s2(beat_s2.lines_used),
    .lines_used_s3(beat_s3.lines_used),
    .divert_s3(divert_s3),
    .divert_s4(divert_s4),
    .user_s4(beat_s4.user),
    .reassembly_s3(reassembly_s3),
    .lookup_s2(lookup_s2),
    .reassembly_ingress_holding_s2(reassembly_ingress_holding_s2),
    .ingress_reassembly_hold_valid(ingress_reassembly_hold_valid),
    .release_pending(release_pending),
    .decision_wait_q(decision_wait_q),
    .reassembly_ingress_release_valid(reassembly_ingress_release_valid),
    .ingress_reassembly_release_ready(ingress_reassembly_release_ready),
    .ingress_reassembly_release_valid(ingress_reassembly_release_valid),
    .ingress_reassembly_release(ingress_reassembly_release),
    .seq_s1(packet_user_s1.seq),
    .release_last(reassembly_ingress_release_beat.last)
);
