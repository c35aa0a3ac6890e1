// ============================================================================
// dmsn_ingress.sv : input arbiter, beat pipeline, packet tags and lines
// ============================================================================

module dmsn_ingress
  import dmsn_pkg::*;
  import dmsn_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Payload in
    input  logic [    BEAT_BITS-1:0] s_axis_tdata,
    input  logic [   BEAT_BYTES-1:0] s_axis_tkeep,
    input  logic                     s_axis_tlast,
    input  logic [TUSER_IN_BITS-1:0] s_axis_tuser,
    input  logic                     s_axis_tvalid,
    output logic                     s_axis_tready,

    // Initialization and configuration
    input  logic        init_done,
    output logic        ingress_init_done,
    input  logic        regs_ingress_scan_enable,
    input  logic        regs_ingress_first_match,
    input  gen_t        command_ingress_generation,
    input  filter_map_t command_ingress_map,
    output filter_map_t ingress_command_map_active,
    input  logic        regs_ingress_reassembly_enable,
    input  seq_t        regs_ingress_hold_window,

    // Policing
    input group_mask_t                regs_ingress_police_enable,
    input police_rate_t  [GROUPS-1:0] regs_ingress_police_rate,
    input police_burst_t [GROUPS-1:0] regs_ingress_police_burst,

    // Front pipeline
    output logic                ingress_window_valid,
    output ingress_beat_t       ingress_window_beat,
    input  logic          [1:0] collector_ingress_credit,
    input  logic                collector_ingress_lower,
    input  tag_t                collector_ingress_lower_tag,
    input  logic                cache_ingress_fill_pending,

    // History buffer
    output logic           ingress_history_tail_valid,
    output line_t          ingress_history_tail_line,
    output line_data_t     ingress_history_tail_data,
    output logic           ingress_history_write_valid,
    output history_write_t ingress_history_write,
    output logic           ingress_history_start_valid,
    output tag_t           ingress_history_start_tag,
    output packet_info_t   ingress_history_start_info,
    output logic           ingress_history_end_valid,
    output tag_t           ingress_history_end_tag,
    output packet_end_t    ingress_history_end_info,

    // Reassembly buffer
    output logic                             ingress_reassembly_lookup_valid,
    output logic             [FLOW_BITS-1:0] ingress_reassembly_lookup_flow,
    input  logic                             reassembly_ingress_holding_s2,
    input  logic                             reassembly_ingress_found,
    input  hole_t                            reassembly_ingress_entry,
    input  hole_view_t                       reassembly_ingress_hole,
    input  logic                             reassembly_ingress_room_new,
    input  logic                             reassembly_ingress_room_append,
    output logic                             ingress_reassembly_hold_valid,
    output hold_request_t                    ingress_reassembly_hold,
    output logic                             ingress_reassembly_write_valid,
    output held_beat_t                       ingress_reassembly_write,
    output logic                             ingress_reassembly_release_valid,
    output release_request_t                 ingress_reassembly_release,
    output logic                             ingress_reassembly_quiet,
    input  logic                             reassembly_ingress_release_pending,
    input  logic                             reassembly_ingress_release_valid,
    input  release_beat_t                    reassembly_ingress_release_beat,
    output logic                             ingress_reassembly_release_ready,

    // Release
    input logic                          release_ingress_tag_free,
    input logic                          release_ingress_lines_free_valid,
    input logic [           LINE_BITS:0] release_ingress_lines_free_count,
    input logic                          release_ingress_settle_valid,
    input tag_t                          release_ingress_settle_tag,
    input logic [REPORT_CHARGE_BITS-1:0] release_ingress_settle_beats,

    // Counters and interrupt causes
    output counter_steps_t ingress_counts,
    output causes_t        ingress_causes
);

  localparam int LINE_COUNT_BITS = LINE_BITS + 1;
  localparam int CREDIT_BITS = $clog2(COLLECTOR_DEPTH + 1);
  localparam int TAG_COUNT_BITS = TAG_BITS + 1;
  localparam int GAP_BITS = $clog2(HOLD_GAP + 1);

  typedef logic [BEATS_BITS-1:0] beats_t;
  typedef logic [LINE_COUNT_BITS-1:0] line_count_t;

  localparam beats_t LAST_FULL_BEAT = beats_t'(FULL_BEATS);
  localparam line_count_t FIRST_BEAT_LINES = line_count_t'(2);
  localparam logic [GAP_BITS-1:0] PACKET_GAP_COUNT = GAP_BITS'(unsigned'(PACKET_GAP));
  localparam logic [GAP_BITS-1:0] HOLD_GAP_COUNT = GAP_BITS'(unsigned'(HOLD_GAP));

  if (FULL_BEATS * BEAT_BYTES != LARGEST_PACKET) begin : g_cut_check
    $error("the largest packet must be a whole number of beats");
  end
  if (LINE_BYTES % BEAT_BYTES != 0) begin : g_line_check
    $error("a history line must hold a whole number of beats");
  end

  // ==========================================================================
  // Stage 0: arbiter and acceptance
  // ==========================================================================

  logic                                 ready_q;
  logic                                 in_packet_q;
  logic                                 packet_released_q;
  logic           [     BEATS_BITS-1:0] packet_beats_q;
  logic                                 packet_cut_q;
  filter_map_t                          packet_map_q;
  logic           [LINE_COUNT_BITS-1:0] free_lines_q;
  logic           [    CREDIT_BITS-1:0] credits_q;
  logic           [ TAG_COUNT_BITS-1:0] free_tags_q;
  logic           [       GAP_BITS-1:0] gap_q;
  logic                                 within_allowance;
  logic                                 hold_spacing;
  logic           [                3:0] enable_history_q;
  logic                                 rate_ready;
  logic                                 context_init_done;

  logic                                 release_pending;
  logic                                 decision_wait_q;
  logic                                 from_release;
  logic                                 base_ready;
  logic                                 accept_port;
  logic                                 accept_release;
  logic           [      BEAT_BITS-1:0] in_data;
  logic           [     BEAT_BYTES-1:0] in_keep;
  logic                                 in_last;
  tuser_in_t                            in_user;
  logic                                 in_cut;

  logic                                 may_open_line;
  logic                                 lines_ready;
  logic                                 accept;
  logic                                 accept_first;
  logic                                 has_bytes;
  logic           [     BEATS_BITS-1:0] beats_before;
  logic                                 cut_before;
  logic                                 cut_event;
  logic                                 takes;
  logic                                 opens_line;
  logic           [                1:0] lines_used;
  logic                                 first_ready;

  // Refunds of diverted beats at stage 3
  logic                                 refund;
  logic           [                1:0] refund_lines;
  logic                                 refund_tag;

  // Policing of the accepted beat
  packet_police_t                       police_accept;

  // Released beats take a packet boundary ahead of the port and then keep
  // the input until their last beat
  assign release_pending = reassembly_ingress_release_pending;
  assign from_release = in_packet_q ? packet_released_q : reassembly_ingress_release_valid;

  // A beat can open a payload line only at a line boundary before the cut
  assign may_open_line = !packet_cut_q && (packet_beats_q != LAST_FULL_BEAT)
                       && (packet_beats_q[BEAT_INDEX_BITS-1:0] == '0);
  assign first_ready = regs_ingress_scan_enable && (free_lines_q >= FIRST_BEAT_LINES)
                     && (free_tags_q != '0);
  assign lines_ready = in_packet_q ? (!may_open_line || (free_lines_q != '0)) : first_ready;
  // A segment is classed with the reassembly enable of the cycle that accepts
  // its first beat, the enable that spaces it here. The hold pipeline needs
  // the longer spacing from the moment reassembly is on until its last flush
  // is pending, which is at most four cycles after it is turned off.
  assign hold_spacing = regs_ingress_reassembly_enable || (enable_history_q != '0)
                      || release_pending || from_release;
  assign rate_ready = within_allowance && (gap_q == '0);
  assign base_ready = ready_q && init_done && (credits_q != '0) && rate_ready && lines_ready;
  assign s_axis_tready = base_ready
                       && (in_packet_q ? !packet_released_q
                                       : !release_pending && !reassembly_ingress_release_valid
                                         && !decision_wait_q);
  assign ingress_reassembly_release_ready = base_ready && (!in_packet_q || packet_released_q);
  assign accept_port = s_axis_tvalid && s_axis_tready;
  assign accept_release = reassembly_ingress_release_valid && ingress_reassembly_release_ready;
  assign accept = accept_port || accept_release;
  assign accept_first = accept && !in_packet_q;

  assign in_data = from_release ? BEAT_BITS'(reassembly_ingress_release_beat.data) : s_axis_tdata;
  assign in_keep = from_release ? reassembly_ingress_release_beat.keep : s_axis_tkeep;
  assign in_last = from_release ? reassembly_ingress_release_beat.last : s_axis_tlast;
  assign in_user = from_release ? reassembly_ingress_release_beat.user : tuser_in_t'(s_axis_tuser);
  assign in_cut = from_release && reassembly_ingress_release_beat.last
                && reassembly_ingress_release_beat.cut;

  // Lines and payload position of this beat
  assign has_bytes = in_last ? in_keep[0] : (&in_keep);
  assign beats_before = in_packet_q ? packet_beats_q : '0;
  assign cut_before = in_packet_q && packet_cut_q;
  assign cut_event = has_bytes && !cut_before && (beats_before == LAST_FULL_BEAT);
  assign takes = has_bytes && !cut_before && !cut_event;
  assign opens_line = takes && (beats_before[BEAT_INDEX_BITS-1:0] == '0);
  assign lines_used = {1'b0, !in_packet_q} + {1'b0, opens_line};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q           <= 1'b0;
      in_packet_q       <= 1'b0;
      packet_released_q <= 1'b0;
      packet_beats_q    <= '0;
      packet_cut_q      <= 1'b0;
      free_lines_q      <= LINE_COUNT_BITS'(HISTORY_LINES);
      credits_q         <= CREDIT_BITS'(COLLECTOR_DEPTH);
      free_tags_q       <= TAG_COUNT_BITS'(TAGS);
      gap_q             <= '0;
      enable_history_q  <= '0;
    end else begin
      enable_history_q <= {enable_history_q[2:0], regs_ingress_reassembly_enable};
      ready_q <= context_init_done;

      if (accept) begin
        in_packet_q    <= !in_last;
        packet_beats_q <= beats_before + BEATS_BITS'(takes);
        packet_cut_q   <= cut_before || cut_event;
      end
      if (accept_first) begin
        packet_released_q <= from_release;
      end

      // Reserved at acceptance, refunded when the beat is diverted
      if (accept || release_ingress_lines_free_valid || refund) begin
        free_lines_q <= free_lines_q
                      + (release_ingress_lines_free_valid ? release_ingress_lines_free_count : '0)
                      + (refund ? LINE_COUNT_BITS'(refund_lines) : '0)
                      - (accept ? LINE_COUNT_BITS'(lines_used) : '0);
      end

      if (accept || (collector_ingress_credit != '0) || refund) begin
        credits_q <= credits_q + CREDIT_BITS'(collector_ingress_credit)
                   + CREDIT_BITS'(refund) - CREDIT_BITS'(accept);
      end

      if (accept_first || release_ingress_tag_free || refund_tag) begin
        free_tags_q <= free_tags_q + TAG_COUNT_BITS'(release_ingress_tag_free)
                     + TAG_COUNT_BITS'(refund_tag) - TAG_COUNT_BITS'(accept_first);
      end

      // Rate match
      if (accept && in_last) begin
        gap_q <= hold_spacing ? HOLD_GAP_COUNT : PACKET_GAP_COUNT;
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_first) begin
      packet_map_q <= command_ingress_map;
    end
  end

  assign ingress_command_map_active = in_packet_q ? packet_map_q : command_ingress_map;
  assign ingress_init_done = context_init_done;

  // ==========================================================================
  // Stage 1: byte count, faults and hole lookup
  // ==========================================================================

  logic                              valid_s1;
  stage_beat_t                       beat_s1;
  logic                              stall_s1;
  logic                              context_read_s1;
  logic                              cut_event_s1;
  logic        [  TUSER_IN_BITS-1:0] packet_user_q;
  logic        [BEAT_COUNT_BITS-1:0] count_s1;
  length_t                           length_s1;
  seq_t                              tcp_length_s1;
  logic                              stream_s1;
  logic                              fault_s1;
  logic                              port_s1;
  logic                              lookup_s1;

  dmsn_ingress_capture u_capture (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .command_ingress_map            (command_ingress_map),
      .command_ingress_generation     (command_ingress_generation),
      .regs_ingress_first_match       (regs_ingress_first_match),
      .s_axis_tvalid                  (s_axis_tvalid),
      .s_axis_tready                  (s_axis_tready),
      .accept                         (accept),
      .accept_first                   (accept_first),
      .in_packet_q                    (in_packet_q),
      .packet_map_q                   (packet_map_q),
      .from_release                   (from_release),
      .in_data                        (in_data),
      .in_keep                        (in_keep),
      .in_last                        (in_last),
      .in_user                        (in_user),
      .in_cut                         (in_cut),
      .has_bytes                      (has_bytes),
      .beats_before                   (beats_before),
      .cut_before                     (cut_before),
      .cut_event                      (cut_event),
      .takes                          (takes),
      .opens_line                     (opens_line),
      .lines_used                     (lines_used),
      .police_accept                  (police_accept),
      .valid_s1                       (valid_s1),
      .beat_s1                        (beat_s1),
      .stall_s1                       (stall_s1),
      .context_read_s1                (context_read_s1),
      .cut_event_s1                   (cut_event_s1),
      .packet_user_q                  (packet_user_q),
      .count_s1                       (count_s1),
      .length_s1                      (length_s1),
      .tcp_length_s1                  (tcp_length_s1),
      .stream_s1                      (stream_s1),
      .fault_s1                       (fault_s1),
      .port_s1                        (port_s1),
      .lookup_s1                      (lookup_s1),
      .ingress_reassembly_lookup_valid(ingress_reassembly_lookup_valid),
      .ingress_reassembly_lookup_flow (ingress_reassembly_lookup_flow)
  );

  // ==========================================================================
  // Stages 2 and 3: flow context and class
  // ==========================================================================

  logic                         valid_s2;
  logic                         valid_s3;
  logic                         valid_s4;
  logic                         lookup_s2;
  logic                         lookup_s3;
  stage_beat_t                  beat_s2;
  stage_beat_t                  beat_s3;
  stage_beat_t                  beat_s4;
  tuser_in_t                    packet_user_s1;
  carry_t                       carried_s4;
  logic                         gap_s4;
  byte_t       [TAIL_BYTES-1:0] tail_s4;
  logic                         gap_event;
  logic                         divert_s3;
  logic                         zero_s3;
  logic                         ahead_s3;
  logic                         ahead_any_s3;
  seq_t                         tcp_end_s3;
  logic                         after_valid_s4;
  seq_t                         after_seq_s4;

  assign packet_user_s1 = beat_s1.first ? beat_s1.user : packet_user_q;

  // The enable of the acceptance cycle, three cycles on, for the beat at
  // stage 3; the pipeline from acceptance to stage 3 never stalls
  logic reassembly_s3;
  assign reassembly_s3 = enable_history_q[2];

  dmsn_flow_context u_flow_context (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .context_ingress_init_done     (context_init_done),
      .ingress_context_reassembly_s3 (reassembly_s3),
      .ingress_context_hold_window   (regs_ingress_hold_window),
      .ingress_context_valid_s1      (valid_s1),
      .ingress_context_first_s1      (beat_s1.first),
      .ingress_context_last_s1       (beat_s1.last),
      .ingress_context_read_s1       (context_read_s1),
      .ingress_context_stream_s1     (stream_s1),
      .ingress_context_flow_s1       (packet_user_s1.flow[FLOW_BITS-1:0]),
      .ingress_context_seq_s1        (packet_user_s1.seq),
      .ingress_context_length_s1     (length_s1),
      .ingress_context_tcp_length_s1 (tcp_length_s1),
      .ingress_context_cut_s1        (beat_s1.cut),
      .ingress_context_count_s1      (count_s1),
      .ingress_context_data_s3       (beat_s3.data),
      .ingress_context_divert_s3     (divert_s3),
      .context_ingress_zero_s3       (zero_s3),
      .context_ingress_ahead_s3      (ahead_s3),
      .context_ingress_ahead_any_s3  (ahead_any_s3),
      .context_ingress_tcp_end_s3    (tcp_end_s3),
      .context_ingress_carried_s4    (carried_s4),
      .context_ingress_gap_s4        (gap_s4),
      .context_ingress_tail_s4       (tail_s4),
      .context_ingress_gap_event     (gap_event),
      .context_ingress_after_valid_s4(after_valid_s4),
      .context_ingress_after_seq_s4  (after_seq_s4)
  );

  // A port segment of a flow that holds segments keeps the input at the
  // packet boundary from its stage 2 until its last beat has passed stage 4,
  // so no segment is accepted between a release trigger and its decision.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_wait_q <= 1'b0;
    end else if (lookup_s2 && reassembly_ingress_holding_s2) begin
      decision_wait_q <= 1'b1;
    end else if (valid_s4 && beat_s4.last && !beat_s4.released) begin
      decision_wait_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2  <= 1'b0;
      valid_s3  <= 1'b0;
      valid_s4  <= 1'b0;
      lookup_s2 <= 1'b0;
      lookup_s3 <= 1'b0;
    end else begin
      valid_s2  <= valid_s1;
      valid_s3  <= valid_s2;
      valid_s4  <= valid_s3;
      lookup_s2 <= lookup_s1;
      lookup_s3 <= lookup_s2;
    end
  end

  police_level_t refill_s2;
  police_level_t refill_s3;
  police_level_t refill_s4;
  logic          fresh_s4;

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      beat_s2        <= beat_s1;
      beat_s2.count  <= count_s1;
      beat_s2.length <= length_s1;
      beat_s2.user   <= packet_user_s1;
    end
    if (valid_s2) begin
      beat_s3   <= beat_s2;
      refill_s3 <= refill_s2;
    end
  end

  // ==========================================================================
  // Stage 3: hold decision
  // ==========================================================================

  logic  hold_new;
  logic  hold_append;
  logic  refused;
  logic  holding_s3;
  hole_t entry_s3;
  seq_t  start_s3;

  dmsn_ingress_hold u_hold (
      .clk                           (clk),
      .reassembly_s3                 (reassembly_s3),
      .valid_s3                      (valid_s3),
      .beat_s3                       (beat_s3),
      .lookup_s3                     (lookup_s3),
      .zero_s3                       (zero_s3),
      .ahead_s3                      (ahead_s3),
      .ahead_any_s3                  (ahead_any_s3),
      .tcp_end_s3                    (tcp_end_s3),
      .reassembly_ingress_found      (reassembly_ingress_found),
      .reassembly_ingress_entry      (reassembly_ingress_entry),
      .reassembly_ingress_hole       (reassembly_ingress_hole),
      .reassembly_ingress_room_new   (reassembly_ingress_room_new),
      .reassembly_ingress_room_append(reassembly_ingress_room_append),
      .divert_s3                     (divert_s3),
      .hold_new                      (hold_new),
      .hold_append                   (hold_append),
      .refused                       (refused),
      .holding_s3                    (holding_s3),
      .entry_s3                      (entry_s3),
      .start_s3                      (start_s3),
      .ingress_reassembly_hold_valid (ingress_reassembly_hold_valid),
      .ingress_reassembly_hold       (ingress_reassembly_hold),
      .ingress_reassembly_write_valid(ingress_reassembly_write_valid),
      .ingress_reassembly_write      (ingress_reassembly_write)
  );

  // ==========================================================================
  // Stage 3: tags and lines of scanned beats
  // ==========================================================================

  logic  assign_s3;
  tag_t  next_tag_q;
  tag_t  packet_tag_q;
  line_t next_line_q;
  line_t payload_line_q;
  tag_t  tag_s3;
  line_t line_s3;

  assign assign_s3 = valid_s3 && !divert_s3;
  assign refund = divert_s3;
  assign refund_lines = beat_s3.lines_used;
  assign refund_tag = divert_s3 && beat_s3.first;

  // Report charges
  dmsn_rate_match u_rate_match (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .accept                      (accept),
      .accept_last                 (in_last),
      .last_s3_valid               (valid_s3 && beat_s3.last),
      .last_s3_divert              (divert_s3),
      .collector_ingress_lower     (collector_ingress_lower),
      .collector_ingress_lower_tag (collector_ingress_lower_tag),
      .cache_ingress_fill_pending  (cache_ingress_fill_pending),
      .release_ingress_settle_valid(release_ingress_settle_valid),
      .release_ingress_settle_tag  (release_ingress_settle_tag),
      .release_ingress_settle_beats(release_ingress_settle_beats),
      .within_allowance            (within_allowance)
  );
  assign tag_s3 = beat_s3.first ? next_tag_q : packet_tag_q;

  always_comb begin
    if (!beat_s3.opens_line) begin
      line_s3 = payload_line_q;
    end else if (beat_s3.first) begin
      line_s3 = next_line_q + 1'b1;
    end else begin
      line_s3 = next_line_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_tag_q  <= '0;
      next_line_q <= '0;
    end else if (assign_s3) begin
      next_tag_q  <= next_tag_q + tag_t'(beat_s3.first);
      next_line_q <= next_line_q + line_t'(beat_s3.lines_used);
    end
  end

  always_ff @(posedge clk) begin
    if (assign_s3 && beat_s3.first) begin
      packet_tag_q <= next_tag_q;
    end
    if (assign_s3 && beat_s3.opens_line) begin
      payload_line_q <= line_s3;
    end
  end

  // ==========================================================================
  // Policing
  // ==========================================================================

  // The refill at stage 2 is the only multiply on the beat path
  logic fresh_s3;

  dmsn_ingress_police u_police (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_ingress_police_enable(regs_ingress_police_enable),
      .regs_ingress_police_rate  (regs_ingress_police_rate),
      .regs_ingress_police_burst (regs_ingress_police_burst),
      .accept_first              (accept_first),
      .in_packet                 (in_packet_q),
      .accept_group_mask         (in_user.group_mask),
      .accept_mode               (police_accept.mode),
      .accept_group              (police_accept.group),
      .accept_burst              (police_accept.burst),
      .accept_rate               (police_accept.rate),
      .rate_s2                   (beat_s2.police.rate),
      .count_s2                  (beat_s2.count),
      .refill_s2                 (refill_s2),
      .valid_s3                  (valid_s3),
      .first_s3                  (beat_s3.first),
      .assign_s3                 (assign_s3),
      .mode_s3                   (beat_s3.police.mode),
      .group_s3                  (beat_s3.police.group),
      .fresh_s3                  (fresh_s3)
  );

  // ==========================================================================
  // Stage 4: outputs
  // ==========================================================================

  logic  divert_s4;
  tag_t  tag_s4;
  line_t tail_line_s4;
  line_t line_s4;
  logic  holding_s4;
  hole_t entry_s4;
  seq_t  start_s4;

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      beat_s4      <= beat_s3;
      fresh_s4     <= fresh_s3;
      refill_s4    <= refill_s3;
      divert_s4    <= divert_s3;
      tag_s4       <= tag_s3;
      tail_line_s4 <= next_line_q;
      line_s4      <= line_s3;
      holding_s4   <= holding_s3;
      entry_s4     <= entry_s3;
      start_s4     <= start_s3;
    end
  end

  dmsn_ingress_output u_output (
      .valid_s4                        (valid_s4),
      .beat_s4                         (beat_s4),
      .divert_s4                       (divert_s4),
      .fresh_s4                        (fresh_s4),
      .refill_s4                       (refill_s4),
      .tag_s4                          (tag_s4),
      .tail_line_s4                    (tail_line_s4),
      .line_s4                         (line_s4),
      .holding_s4                      (holding_s4),
      .entry_s4                        (entry_s4),
      .start_s4                        (start_s4),
      .carried_s4                      (carried_s4),
      .gap_s4                          (gap_s4),
      .tail_s4                         (tail_s4),
      .after_valid_s4                  (after_valid_s4),
      .after_seq_s4                    (after_seq_s4),
      .ingress_window_valid            (ingress_window_valid),
      .ingress_window_beat             (ingress_window_beat),
      .ingress_history_tail_valid      (ingress_history_tail_valid),
      .ingress_history_tail_line       (ingress_history_tail_line),
      .ingress_history_tail_data       (ingress_history_tail_data),
      .ingress_history_write_valid     (ingress_history_write_valid),
      .ingress_history_write           (ingress_history_write),
      .ingress_history_start_valid     (ingress_history_start_valid),
      .ingress_history_start_tag       (ingress_history_start_tag),
      .ingress_history_start_info      (ingress_history_start_info),
      .ingress_history_end_valid       (ingress_history_end_valid),
      .ingress_history_end_tag         (ingress_history_end_tag),
      .ingress_history_end_info        (ingress_history_end_info),
      .ingress_reassembly_release_valid(ingress_reassembly_release_valid),
      .ingress_reassembly_release      (ingress_reassembly_release)
  );

  // Nothing from the port is in progress or in flight
  assign ingress_reassembly_quiet = !(in_packet_q && !packet_released_q) && !port_s1
                                  && !(valid_s2 && !beat_s2.released)
                                  && !(valid_s3 && !beat_s3.released)
                                  && !(valid_s4 && !beat_s4.released);

  // ==========================================================================
  // Counters and causes
  // ==========================================================================

  logic released_fill;
  logic released_flush;

  assign released_fill  = accept_release && !in_packet_q && reassembly_ingress_release_beat.fill;
  assign released_flush = accept_release && !in_packet_q && !reassembly_ingress_release_beat.fill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_counts <= '0;
      ingress_causes <= '0;
    end else begin
      ingress_counts                        <= '0;
      ingress_counts[COUNT_INPUT_STALLS]    <= COUNT_STEP_BITS'(stall_s1);
      ingress_counts[COUNT_PACKETS_IN]      <= COUNT_STEP_BITS'(port_s1 && beat_s1.first);
      ingress_counts[COUNT_BYTES_IN]        <= port_s1 ? COUNT_STEP_BITS'(count_s1) : '0;
      ingress_counts[COUNT_OVERSIZE]        <= COUNT_STEP_BITS'(port_s1 && cut_event_s1);
      ingress_counts[COUNT_PROTOCOL_FAULTS] <= COUNT_STEP_BITS'(valid_s1 && fault_s1);
      ingress_counts[COUNT_SEQUENCE_GAPS]   <= COUNT_STEP_BITS'(gap_event);
      ingress_counts[COUNT_HELD]            <= COUNT_STEP_BITS'(hold_new || hold_append);
      ingress_counts[COUNT_REFUSED]         <= COUNT_STEP_BITS'(refused);
      ingress_counts[COUNT_RELEASED]        <= COUNT_STEP_BITS'(released_fill);
      ingress_counts[COUNT_FLUSHED]         <= COUNT_STEP_BITS'(released_flush);
      ingress_causes                        <= '0;
      ingress_causes[CAUSE_PROTOCOL_FAULT]  <= valid_s1 && fault_s1;
    end
  end

endmodule
