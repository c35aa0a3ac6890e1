// ============================================================================
// dmsn_ingress.sv : input arbiter, hold decision, packet tags and lines
// ============================================================================

module dmsn_ingress
  import dmsn_pkg::*;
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
    input logic               release_ingress_tag_free,
    input logic               release_ingress_lines_free_valid,
    input logic [LINE_BITS:0] release_ingress_lines_free_count,
    input logic                          release_ingress_settle_valid,
    input tag_t                          release_ingress_settle_tag,
    input logic [REPORT_CHARGE_BITS-1:0] release_ingress_settle_beats,

    // Counters and interrupt causes
    output counter_steps_t ingress_counts,
    output causes_t        ingress_causes
);

  localparam int FULL_BEATS = LARGEST_PACKET / BEAT_BYTES;
  localparam int BEATS_BITS = $clog2(FULL_BEATS + 1);
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int LINE_COUNT_BITS = LINE_BITS + 1;
  localparam int CREDIT_BITS = $clog2(COLLECTOR_DEPTH + 1);
  localparam int TAG_COUNT_BITS = TAG_BITS + 1;
  localparam int GAP_BITS = $clog2(HOLD_GAP + 1);
  localparam int USER_FIELD_BITS = TUSER_IN_BITS - 1;

  typedef logic [BEAT_COUNT_BITS-1:0] count_t;
  typedef logic [BEATS_BITS-1:0] beats_t;
  typedef logic [LINE_COUNT_BITS-1:0] line_count_t;
  typedef logic [FLOW_FIELD_BITS-1:0] flow_field_t;

  localparam beats_t LAST_FULL_BEAT = beats_t'(FULL_BEATS);
  localparam line_count_t FIRST_BEAT_LINES = line_count_t'(2);
  localparam flow_field_t FLOW_LIMIT = flow_field_t'(FLOWS);
  localparam logic [GAP_BITS-1:0] PACKET_GAP_COUNT = GAP_BITS'(unsigned'(PACKET_GAP));
  localparam logic [GAP_BITS-1:0] HOLD_GAP_COUNT = GAP_BITS'(unsigned'(HOLD_GAP));

  if (FULL_BEATS * BEAT_BYTES != LARGEST_PACKET) begin : g_cut_check
    $error("the largest packet must be a whole number of beats");
  end
  if (LINE_BYTES % BEAT_BYTES != 0) begin : g_line_check
    $error("a history line must hold a whole number of beats");
  end

  // Policing taken at the packet's first beat, with the rate until the refill
  typedef struct packed {
    police_mode_e  mode;
    group_t        group;
    police_burst_t burst;
    police_rate_t  rate;
  } packet_police_t;

  // Beat record between stages
  typedef struct packed {
    logic                       first;
    logic                       last;
    logic                       released;
    beat_data_t                 data;
    pos_t                       offset;
    logic [BEAT_COUNT_BITS-1:0] count;
    length_t                    length;
    logic                       cut;
    logic                       opens_line;
    logic [1:0]                 lines_used;
    filter_map_t                map;
    logic [BEAT_INDEX_BITS-1:0] beat_index;
    gen_t                       generation;
    logic                       first_match_mode;
    packet_police_t             police;
    tuser_in_t                  user;
  } stage_beat_t;

  // ==========================================================================
  // Stage 0: arbiter and acceptance
  // ==========================================================================

  logic                              ready_q;
  logic                              in_packet_q;
  logic                              packet_released_q;
  logic        [     BEATS_BITS-1:0] packet_beats_q;
  logic                              packet_cut_q;
  filter_map_t                       packet_map_q;
  logic        [LINE_COUNT_BITS-1:0] free_lines_q;
  logic        [    CREDIT_BITS-1:0] credits_q;
  logic        [ TAG_COUNT_BITS-1:0] free_tags_q;
  logic        [       GAP_BITS-1:0] gap_q;
  logic                              within_allowance;
  logic                              hold_spacing;
  logic        [                3:0] enable_history_q;
  logic                              rate_ready;
  logic                              context_init_done;

  logic                              release_pending;
  logic                              decision_wait_q;
  logic                              from_release;
  logic                              base_ready;
  logic                              accept_port;
  logic                              accept_release;
  logic        [      BEAT_BITS-1:0] in_data;
  logic        [     BEAT_BYTES-1:0] in_keep;
  logic                              in_last;
  tuser_in_t                         in_user;
  logic                              in_cut;

  logic                              may_open_line;
  logic                              lines_ready;
  logic                              accept;
  logic                              accept_first;
  logic                              has_bytes;
  logic        [     BEATS_BITS-1:0] beats_before;
  logic                              cut_before;
  logic                              cut_event;
  logic                              takes;
  logic                              opens_line;
  logic        [                1:0] lines_used;
  logic                              first_ready;

  // Refunds of diverted beats at stage 3
  logic                              refund;
  logic        [                1:0] refund_lines;
  logic                              refund_tag;

  // Policing of the accepted beat
  packet_police_t police_accept;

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
  // The hold pipeline needs the longer spacing from the moment reassembly is
  // on until its last flush is pending, which is at most four cycles after
  // it is turned off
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

  logic                            valid_s1;
  stage_beat_t                     beat_s1;
  logic        [   BEAT_BYTES-1:0] keep_s1;
  logic                            takes_s1;
  logic                            has_bytes_s1;
  logic                            cut_event_s1;
  logic                            stall_s1;
  logic                            tracked_s1;
  logic                            range_fault_s1;
  logic                            context_read_s1;
  logic        [TUSER_IN_BITS-1:0] packet_user_q;
  logic                            packet_stream_q;
  seq_t                            tcp_running_q;
  logic                            flow_in_range;

  // Flow range checked at acceptance so that the context read starts from a flop
  assign flow_in_range = (in_user.flow < FLOW_LIMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1        <= 1'b0;
      stall_s1        <= 1'b0;
      context_read_s1 <= 1'b0;
    end else begin
      valid_s1        <= accept;
      stall_s1        <= s_axis_tvalid && !s_axis_tready;
      context_read_s1 <= accept_first && in_user.stream && flow_in_range;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      beat_s1.first            <= !in_packet_q;
      beat_s1.last             <= in_last;
      beat_s1.released         <= from_release;
      beat_s1.data             <= beat_data_t'(in_data);
      beat_s1.offset           <= pos_t'(beats_before) << BEAT_SHIFT;
      beat_s1.count            <= '0;
      beat_s1.length           <= '0;
      beat_s1.cut              <= cut_before || cut_event || in_cut;
      beat_s1.opens_line       <= opens_line;
      beat_s1.lines_used       <= lines_used;
      beat_s1.map              <= in_packet_q ? packet_map_q : command_ingress_map;
      beat_s1.beat_index       <= beats_before[BEAT_INDEX_BITS-1:0];
      beat_s1.generation       <= command_ingress_generation;
      beat_s1.first_match_mode <= regs_ingress_first_match;
      beat_s1.police           <= police_accept;
      beat_s1.user             <= in_user;
      keep_s1                  <= in_keep;
      takes_s1                 <= takes;
      has_bytes_s1             <= has_bytes;
      cut_event_s1             <= cut_event;
      tracked_s1               <= in_user.stream && flow_in_range;
      range_fault_s1           <= in_user.stream && !flow_in_range;
    end
  end

  // Bytes from bit 0 up to the first clear keep bit
  logic    [BEAT_COUNT_BITS-1:0] keep_run;
  logic                          keep_hole;
  logic    [BEAT_COUNT_BITS-1:0] count_s1;
  logic    [BEAT_COUNT_BITS-1:0] tcp_count_s1;
  length_t                       length_s1;
  seq_t                          tcp_length_s1;
  logic                          stream_s1;
  logic                          user_changed;
  logic                          fault_s1;
  logic                          port_s1;

  always_comb begin
    keep_run = BEAT_COUNT_BITS'(BEAT_BYTES);
    for (int index = BEAT_BYTES - 1; index >= 0; index--) begin
      if (!keep_s1[index]) begin
        keep_run = count_t'(index);
      end
    end
  end

  assign keep_hole = ((keep_s1 + 1'b1) & keep_s1) != '0;
  assign count_s1 = !takes_s1 ? '0 : beat_s1.last ? keep_run : BEAT_COUNT_BITS'(BEAT_BYTES);
  assign length_s1 = length_t'(beat_s1.offset) + length_t'(count_s1);

  // The TCP length counts the bytes after an oversize cut as well
  assign tcp_count_s1 = !has_bytes_s1 ? '0 : beat_s1.last ? keep_run : BEAT_COUNT_BITS'(BEAT_BYTES);
  assign tcp_length_s1 = (beat_s1.first ? '0 : tcp_running_q) + SEQ_BITS'(tcp_count_s1);

  assign port_s1 = valid_s1 && !beat_s1.released;
  assign stream_s1 = beat_s1.first ? tracked_s1 : packet_stream_q;
  assign user_changed = !beat_s1.first
                      && (beat_s1.user[USER_FIELD_BITS-1:0] != packet_user_q[USER_FIELD_BITS-1:0]);
  assign fault_s1 = !beat_s1.released
                  && ((beat_s1.last ? keep_hole : !(&keep_s1)) || user_changed
                      || (beat_s1.user.eos != beat_s1.last)
                      || (beat_s1.first && range_fault_s1));

  always_ff @(posedge clk) begin
    if (valid_s1 && beat_s1.first) begin
      packet_user_q   <= beat_s1.user;
      packet_stream_q <= tracked_s1;
    end
    if (valid_s1) begin
      tcp_running_q <= tcp_length_s1;
    end
  end

  // A port segment of a tracked flow looks up its hole entry
  logic lookup_s1;

  assign lookup_s1 = port_s1 && beat_s1.first && tracked_s1;
  assign ingress_reassembly_lookup_valid = lookup_s1;
  assign ingress_reassembly_lookup_flow = beat_s1.user.flow[FLOW_BITS-1:0];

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

  dmsn_flow_context u_flow_context (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .context_ingress_init_done        (context_init_done),
      .ingress_context_reassembly_enable(regs_ingress_reassembly_enable),
      .ingress_context_hold_window      (regs_ingress_hold_window),
      .ingress_context_valid_s1         (valid_s1),
      .ingress_context_first_s1         (beat_s1.first),
      .ingress_context_last_s1          (beat_s1.last),
      .ingress_context_read_s1          (context_read_s1),
      .ingress_context_stream_s1        (stream_s1),
      .ingress_context_flow_s1          (packet_user_s1.flow[FLOW_BITS-1:0]),
      .ingress_context_seq_s1           (packet_user_s1.seq),
      .ingress_context_length_s1        (length_s1),
      .ingress_context_tcp_length_s1    (tcp_length_s1),
      .ingress_context_cut_s1           (beat_s1.cut),
      .ingress_context_count_s1         (count_s1),
      .ingress_context_data_s3          (beat_s3.data),
      .ingress_context_divert_s3        (divert_s3),
      .context_ingress_zero_s3          (zero_s3),
      .context_ingress_ahead_s3         (ahead_s3),
      .context_ingress_ahead_any_s3     (ahead_any_s3),
      .context_ingress_tcp_end_s3       (tcp_end_s3),
      .context_ingress_carried_s4       (carried_s4),
      .context_ingress_gap_s4           (gap_s4),
      .context_ingress_tail_s4          (tail_s4),
      .context_ingress_gap_event        (gap_event),
      .context_ingress_after_valid_s4   (after_valid_s4),
      .context_ingress_after_seq_s4     (after_seq_s4)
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

  // The flow's entry as the reassembly buffer sees it in this cycle
  logic found;
  logic holding;
  logic contiguous;
  logic hold_new;
  logic hold_append;
  logic joins;
  logic refuse_join;
  logic off_join;
  logic refused;
  logic divert_first;
  logic packet_divert_q;

  assign found = lookup_s3 && reassembly_ingress_found;
  assign holding = found && !reassembly_ingress_hole.releasing;
  assign contiguous = (beat_s3.user.seq == reassembly_ingress_hole.tcp_end);

  assign joins = found && reassembly_ingress_hole.releasing && !zero_s3;
  assign hold_new = lookup_s3 && !found && ahead_s3 && reassembly_ingress_room_new;
  assign hold_append = holding && ahead_s3 && contiguous && reassembly_ingress_room_append;
  // With reassembly off, a segment of a flow that still holds segments
  // flushes them and joins, so it never overtakes them
  assign off_join = holding && !regs_ingress_reassembly_enable && !zero_s3;
  assign refuse_join = holding && ((ahead_any_s3 && !hold_append) || off_join);
  assign refused = (holding && ahead_any_s3 && !hold_append)
                 || (lookup_s3 && !found && ahead_s3 && !hold_new);
  assign divert_first = joins || hold_new || hold_append || refuse_join;
  assign divert_s3 = valid_s3 && (beat_s3.first ? divert_first : packet_divert_q);


  always_comb begin
    ingress_reassembly_hold.op = HOLE_HOLD;
    if (joins) begin
      ingress_reassembly_hold.op = HOLE_JOIN;
    end else if (refuse_join) begin
      ingress_reassembly_hold.op = HOLE_REFUSE_JOIN;
    end
  end

  assign ingress_reassembly_hold_valid = divert_first;
  assign ingress_reassembly_hold.found = found;
  assign ingress_reassembly_hold.entry = reassembly_ingress_entry;
  assign ingress_reassembly_hold.user = beat_s3.user;

  // Every beat of a diverted segment goes to the buffer
  assign ingress_reassembly_write_valid = divert_s3;
  assign ingress_reassembly_write.last = beat_s3.last;
  assign ingress_reassembly_write.data = beat_s3.data;
  assign ingress_reassembly_write.count = beat_s3.count;
  assign ingress_reassembly_write.length = beat_s3.length;
  assign ingress_reassembly_write.cut = beat_s3.cut;
  assign ingress_reassembly_write.tcp_end = tcp_end_s3;

  // A scanned segment of a holding flow may release it at its last beat
  logic  packet_holding_q;
  hole_t packet_entry_q;
  seq_t  packet_start_q;
  logic  holding_s3;
  hole_t entry_s3;
  seq_t  start_s3;

  assign holding_s3 = beat_s3.first ? (holding && !divert_first) : packet_holding_q;
  assign entry_s3   = beat_s3.first ? reassembly_ingress_entry : packet_entry_q;
  assign start_s3   = beat_s3.first ? reassembly_ingress_hole.start : packet_start_q;

  always_ff @(posedge clk) begin
    if (valid_s3 && beat_s3.first) begin
      packet_divert_q  <= divert_first;
      packet_holding_q <= holding && !divert_first;
      packet_entry_q   <= reassembly_ingress_entry;
      packet_start_q   <= reassembly_ingress_hole.start;
    end
  end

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
  logic  scanned_s4;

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

  assign scanned_s4 = valid_s4 && !divert_s4;

  // Line reservations end at stage 3
  wire lines_unused;
  assign lines_unused = ^{beat_s4.opens_line, beat_s4.lines_used};

  // The rate ends in the refill at stage 2
  wire rate_unused;
  assign rate_unused = ^beat_s4.police.rate;

  assign ingress_window_valid = scanned_s4;
  assign ingress_window_beat.meta.tag = tag_s4;
  assign ingress_window_beat.meta.offset = beat_s4.offset;
  assign ingress_window_beat.meta.count = beat_s4.count;
  assign ingress_window_beat.meta.first = beat_s4.first;
  assign ingress_window_beat.meta.last = beat_s4.last;
  assign ingress_window_beat.meta.carried = carried_s4;
  assign ingress_window_beat.meta.map = beat_s4.map;
  assign ingress_window_beat.meta.police.mode = beat_s4.police.mode;
  assign ingress_window_beat.meta.police.group = beat_s4.police.group;
  assign ingress_window_beat.meta.police.fresh = fresh_s4;
  assign ingress_window_beat.meta.police.burst = beat_s4.police.burst;
  assign ingress_window_beat.meta.police.refill = refill_s4;
  assign ingress_window_beat.data = beat_s4.data;
  assign ingress_window_beat.carry = tail_s4[TAIL_BYTES-1-:HISTORY_BYTES];

  // Tail line holds the carried bytes right-aligned, byte 0 unused
  assign ingress_history_tail_valid = scanned_s4 && beat_s4.first;
  assign ingress_history_tail_line = tail_line_s4;
  assign ingress_history_tail_data = line_data_t'({tail_s4, 8'h00});

  assign ingress_history_write_valid = scanned_s4 && (beat_s4.count != '0);
  assign ingress_history_write.line = line_s4;
  assign ingress_history_write.beat = beat_s4.beat_index;
  assign ingress_history_write.data = beat_s4.data;

  assign ingress_history_start_valid = scanned_s4 && beat_s4.first;
  assign ingress_history_start_tag = tag_s4;
  assign ingress_history_start_info.generation = beat_s4.generation;
  assign ingress_history_start_info.group_mask = beat_s4.user.group_mask;
  assign ingress_history_start_info.carried = carried_s4;
  assign ingress_history_start_info.first_match_mode = beat_s4.first_match_mode;
  assign ingress_history_start_info.gap = gap_s4;
  assign ingress_history_start_info.held = beat_s4.released;
  assign ingress_history_start_info.first_line = tail_line_s4;
  assign ingress_history_start_info.user = beat_s4.user;

  assign ingress_history_end_valid = scanned_s4 && beat_s4.last;
  assign ingress_history_end_tag = tag_s4;
  assign ingress_history_end_info.length = beat_s4.length;
  assign ingress_history_end_info.oversize = beat_s4.cut;

  // Release compare of the context after the packet with the held start
  seq_t after_distance;
  logic release_fill;
  logic release_flush;

  assign after_distance = after_seq_s4 - start_s4;
  assign release_fill = after_valid_s4 && (after_seq_s4 == start_s4);
  assign release_flush = !after_valid_s4 || ((after_distance != '0) && !after_distance[SEQ_BITS-1]);

  assign ingress_reassembly_release_valid = scanned_s4 && beat_s4.last && !beat_s4.released
                                          && holding_s4 && (release_fill || release_flush);
  assign ingress_reassembly_release.fill = release_fill;
  assign ingress_reassembly_release.entry = entry_s4;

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
