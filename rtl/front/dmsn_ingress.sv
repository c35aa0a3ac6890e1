// ============================================================================
// dmsn_ingress.sv : input stream acceptance, packet tags and history lines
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

    // Front pipeline
    output logic                ingress_window_valid,
    output ingress_beat_t       ingress_window_beat,
    input  logic          [1:0] collector_ingress_credit,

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

    // Release
    input logic               release_ingress_tag_free,
    input logic               release_ingress_lines_free_valid,
    input logic [LINE_BITS:0] release_ingress_lines_free_count,
    input logic               release_ingress_report_beat,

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
  localparam int DEBT_BITS = 8;
  localparam int USER_FIELD_BITS = TUSER_IN_BITS - 1;

  typedef logic [BEAT_COUNT_BITS-1:0] count_t;
  typedef logic [BEATS_BITS-1:0] beats_t;
  typedef logic [LINE_COUNT_BITS-1:0] line_count_t;
  typedef logic [FLOW_FIELD_BITS-1:0] flow_field_t;

  localparam beats_t LAST_FULL_BEAT = beats_t'(FULL_BEATS);
  localparam line_count_t FIRST_BEAT_LINES = line_count_t'(2);
  localparam flow_field_t FLOW_LIMIT = flow_field_t'(FLOWS);

  if (FULL_BEATS * BEAT_BYTES != LARGEST_PACKET) begin : g_cut_check
    $error("the largest packet must be a whole number of beats");
  end
  if (LINE_BYTES % BEAT_BYTES != 0) begin : g_line_check
    $error("a history line must hold a whole number of beats");
  end

  // Beat record between stages
  typedef struct packed {
    logic                       first;
    logic                       last;
    beat_data_t                 data;
    pos_t                       offset;
    logic [BEAT_COUNT_BITS-1:0] count;
    length_t                    length;
    logic                       cut;
    tag_t                       tag;
    filter_map_t                map;
    line_t                      tail_line;
    line_t                      line;
    logic [BEAT_INDEX_BITS-1:0] beat_index;
    gen_t                       generation;
    logic                       first_match_mode;
    tuser_in_t                  user;
  } stage_beat_t;

  // ==========================================================================
  // Stage 0: acceptance
  // ==========================================================================

  logic                              ready_q;
  logic                              in_packet_q;
  logic        [     BEATS_BITS-1:0] packet_beats_q;
  logic                              packet_cut_q;
  tag_t                              packet_tag_q;
  filter_map_t                       packet_map_q;
  line_t                             payload_line_q;
  line_t                             next_line_q;
  logic        [LINE_COUNT_BITS-1:0] free_lines_q;
  logic        [    CREDIT_BITS-1:0] credits_q;
  logic        [ TAG_COUNT_BITS-1:0] free_tags_q;
  tag_t                              next_tag_q;
  logic        [      DEBT_BITS-1:0] debt_q;
  logic                              context_init_done;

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
  line_t                             beat_line;
  logic        [                1:0] lines_used;
  logic                              first_ready;

  // A beat can open a payload line only at a line boundary before the cut
  assign may_open_line = !packet_cut_q && (packet_beats_q != LAST_FULL_BEAT)
                       && (packet_beats_q[BEAT_INDEX_BITS-1:0] == '0);
  assign first_ready = regs_ingress_scan_enable && (free_lines_q >= FIRST_BEAT_LINES)
                     && (free_tags_q != '0);
  assign lines_ready = in_packet_q ? (!may_open_line || (free_lines_q != '0)) : first_ready;
  assign s_axis_tready = ready_q && init_done && (credits_q != '0) && (debt_q == '0) && lines_ready;
  assign accept = s_axis_tvalid && s_axis_tready;
  assign accept_first = accept && !in_packet_q;

  // Lines and payload position of this beat
  assign has_bytes = s_axis_tlast ? s_axis_tkeep[0] : (&s_axis_tkeep);
  assign beats_before = in_packet_q ? packet_beats_q : '0;
  assign cut_before = in_packet_q && packet_cut_q;
  assign cut_event = has_bytes && !cut_before && (beats_before == LAST_FULL_BEAT);
  assign takes = has_bytes && !cut_before && !cut_event;
  assign opens_line = takes && (beats_before[BEAT_INDEX_BITS-1:0] == '0);
  assign lines_used = {1'b0, !in_packet_q} + {1'b0, opens_line};

  always_comb begin
    if (!opens_line) begin
      beat_line = payload_line_q;
    end else if (!in_packet_q) begin
      beat_line = next_line_q + 1'b1;
    end else begin
      beat_line = next_line_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q        <= 1'b0;
      in_packet_q    <= 1'b0;
      packet_beats_q <= '0;
      packet_cut_q   <= 1'b0;
      next_line_q    <= '0;
      free_lines_q   <= LINE_COUNT_BITS'(HISTORY_LINES);
      credits_q      <= CREDIT_BITS'(COLLECTOR_DEPTH);
      free_tags_q    <= TAG_COUNT_BITS'(TAGS);
      next_tag_q     <= '0;
      debt_q         <= '0;
    end else begin
      ready_q <= context_init_done;

      if (accept) begin
        in_packet_q    <= !s_axis_tlast;
        packet_beats_q <= beats_before + BEATS_BITS'(takes);
        packet_cut_q   <= cut_before || cut_event;
        next_line_q    <= next_line_q + line_t'(lines_used);
      end

      if (accept || release_ingress_lines_free_valid) begin
        free_lines_q <= free_lines_q
                      + (release_ingress_lines_free_valid ? release_ingress_lines_free_count : '0)
                      - (accept ? LINE_COUNT_BITS'(lines_used) : '0);
      end

      if (accept || (collector_ingress_credit != '0)) begin
        credits_q <= credits_q + CREDIT_BITS'(collector_ingress_credit) - CREDIT_BITS'(accept);
      end

      if (accept_first != release_ingress_tag_free) begin
        free_tags_q <= accept_first ? free_tags_q - 1'b1 : free_tags_q + 1'b1;
      end
      if (accept_first) begin
        next_tag_q <= next_tag_q + 1'b1;
      end

      // Rate match: one withheld cycle per report beat
      if ((debt_q != '0) || (accept && s_axis_tlast) || release_ingress_report_beat) begin
        debt_q <= debt_q - DEBT_BITS'(debt_q != '0)
                + ((accept && s_axis_tlast) ? DEBT_BITS'(PACKET_WITHHOLD) : '0)
                + DEBT_BITS'(release_ingress_report_beat);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_first) begin
      packet_tag_q <= next_tag_q;
      packet_map_q <= command_ingress_map;
    end
    if (accept && opens_line) begin
      payload_line_q <= beat_line;
    end
  end

  assign ingress_command_map_active = in_packet_q ? packet_map_q : command_ingress_map;
  assign ingress_init_done = context_init_done;

  // ==========================================================================
  // Stage 1: byte count and faults
  // ==========================================================================

  logic                            valid_s1;
  stage_beat_t                     beat_s1;
  logic        [   BEAT_BYTES-1:0] keep_s1;
  logic                            takes_s1;
  logic                            cut_event_s1;
  logic                            stall_s1;
  logic                            tracked_s1;
  logic                            range_fault_s1;
  logic                            context_read_s1;
  logic        [TUSER_IN_BITS-1:0] packet_user_q;
  logic                            packet_stream_q;
  tuser_in_t                       user_in;
  logic                            flow_in_range;

  // Flow range checked at acceptance so that the context read starts from a flop
  assign user_in = tuser_in_t'(s_axis_tuser);
  assign flow_in_range = (user_in.flow < FLOW_LIMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1        <= 1'b0;
      stall_s1        <= 1'b0;
      context_read_s1 <= 1'b0;
    end else begin
      valid_s1        <= accept;
      stall_s1        <= s_axis_tvalid && !s_axis_tready;
      context_read_s1 <= accept_first && user_in.stream && flow_in_range;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      beat_s1.first            <= !in_packet_q;
      beat_s1.last             <= s_axis_tlast;
      beat_s1.data             <= beat_data_t'(s_axis_tdata);
      beat_s1.offset           <= pos_t'(beats_before) << BEAT_SHIFT;
      beat_s1.count            <= '0;
      beat_s1.length           <= '0;
      beat_s1.cut              <= cut_before || cut_event;
      beat_s1.tag              <= in_packet_q ? packet_tag_q : next_tag_q;
      beat_s1.map              <= in_packet_q ? packet_map_q : command_ingress_map;
      beat_s1.tail_line        <= next_line_q;
      beat_s1.line             <= beat_line;
      beat_s1.beat_index       <= beats_before[BEAT_INDEX_BITS-1:0];
      beat_s1.generation       <= command_ingress_generation;
      beat_s1.first_match_mode <= regs_ingress_first_match;
      beat_s1.user             <= user_in;
      keep_s1                  <= s_axis_tkeep;
      takes_s1                 <= takes;
      cut_event_s1             <= cut_event;
      tracked_s1               <= user_in.stream && flow_in_range;
      range_fault_s1           <= user_in.stream && !flow_in_range;
    end
  end

  // Bytes from bit 0 up to the first clear keep bit
  logic    [BEAT_COUNT_BITS-1:0] keep_run;
  logic                          keep_hole;
  logic    [BEAT_COUNT_BITS-1:0] count_s1;
  length_t                       length_s1;
  logic                          stream_s1;
  logic                          user_changed;
  logic                          fault_s1;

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

  assign stream_s1 = beat_s1.first ? tracked_s1 : packet_stream_q;
  assign user_changed = !beat_s1.first
                      && (beat_s1.user[USER_FIELD_BITS-1:0] != packet_user_q[USER_FIELD_BITS-1:0]);
  assign fault_s1 = (beat_s1.last ? keep_hole : !(&keep_s1)) || user_changed
                  || (beat_s1.user.eos != beat_s1.last)
                  || (beat_s1.first && range_fault_s1);

  always_ff @(posedge clk) begin
    if (valid_s1 && beat_s1.first) begin
      packet_user_q   <= beat_s1.user;
      packet_stream_q <= tracked_s1;
    end
  end

  // ==========================================================================
  // Stages 2 to 4: flow context
  // ==========================================================================

  logic                         valid_s2;
  logic                         valid_s3;
  logic                         valid_s4;
  stage_beat_t                  beat_s2;
  stage_beat_t                  beat_s3;
  stage_beat_t                  beat_s4;
  tuser_in_t                    packet_user_s1;
  carry_t                       carried_s4;
  logic                         gap_s4;
  byte_t       [TAIL_BYTES-1:0] tail_s4;
  logic                         gap_event;

  assign packet_user_s1 = beat_s1.first ? beat_s1.user : packet_user_q;

  dmsn_flow_context u_flow_context (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .context_ingress_init_done (context_init_done),
      .ingress_context_valid_s1  (valid_s1),
      .ingress_context_first_s1  (beat_s1.first),
      .ingress_context_last_s1   (beat_s1.last),
      .ingress_context_read_s1   (context_read_s1),
      .ingress_context_stream_s1 (stream_s1),
      .ingress_context_flow_s1   (packet_user_s1.flow[FLOW_BITS-1:0]),
      .ingress_context_seq_s1    (packet_user_s1.seq),
      .ingress_context_length_s1 (length_s1),
      .ingress_context_cut_s1    (beat_s1.cut),
      .ingress_context_count_s1  (count_s1),
      .ingress_context_data_s3   (beat_s3.data),
      .context_ingress_carried_s4(carried_s4),
      .context_ingress_gap_s4    (gap_s4),
      .context_ingress_tail_s4   (tail_s4),
      .context_ingress_gap_event (gap_event)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      beat_s2        <= beat_s1;
      beat_s2.count  <= count_s1;
      beat_s2.length <= length_s1;
      beat_s2.user   <= packet_user_s1;
    end
    if (valid_s2) begin
      beat_s3 <= beat_s2;
    end
    if (valid_s3) begin
      beat_s4 <= beat_s3;
    end
  end

  // ==========================================================================
  // Stage 4: outputs
  // ==========================================================================

  assign ingress_window_valid = valid_s4;
  assign ingress_window_beat.meta.tag = beat_s4.tag;
  assign ingress_window_beat.meta.offset = beat_s4.offset;
  assign ingress_window_beat.meta.count = beat_s4.count;
  assign ingress_window_beat.meta.first = beat_s4.first;
  assign ingress_window_beat.meta.last = beat_s4.last;
  assign ingress_window_beat.meta.carried = carried_s4;
  assign ingress_window_beat.meta.map = beat_s4.map;
  assign ingress_window_beat.data = beat_s4.data;
  assign ingress_window_beat.carry = tail_s4[TAIL_BYTES-1-:HISTORY_BYTES];

  // Tail line holds the carried bytes right-aligned, byte 0 unused
  assign ingress_history_tail_valid = valid_s4 && beat_s4.first;
  assign ingress_history_tail_line = beat_s4.tail_line;
  assign ingress_history_tail_data = line_data_t'({tail_s4, 8'h00});

  assign ingress_history_write_valid = valid_s4 && (beat_s4.count != '0);
  assign ingress_history_write.line = beat_s4.line;
  assign ingress_history_write.beat = beat_s4.beat_index;
  assign ingress_history_write.data = beat_s4.data;

  assign ingress_history_start_valid = valid_s4 && beat_s4.first;
  assign ingress_history_start_tag = beat_s4.tag;
  assign ingress_history_start_info.generation = beat_s4.generation;
  assign ingress_history_start_info.group_mask = beat_s4.user.group_mask;
  assign ingress_history_start_info.carried = carried_s4;
  assign ingress_history_start_info.first_match_mode = beat_s4.first_match_mode;
  assign ingress_history_start_info.gap = gap_s4;
  assign ingress_history_start_info.first_line = beat_s4.tail_line;
  assign ingress_history_start_info.user = beat_s4.user;

  assign ingress_history_end_valid = valid_s4 && beat_s4.last;
  assign ingress_history_end_tag = beat_s4.tag;
  assign ingress_history_end_info.length = beat_s4.length;
  assign ingress_history_end_info.oversize = beat_s4.cut;

  // ==========================================================================
  // Counters and causes
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_counts <= '0;
      ingress_causes <= '0;
    end else begin
      ingress_counts                        <= '0;
      ingress_counts[COUNT_INPUT_STALLS]    <= COUNT_STEP_BITS'(stall_s1);
      ingress_counts[COUNT_PACKETS_IN]      <= COUNT_STEP_BITS'(valid_s1 && beat_s1.first);
      ingress_counts[COUNT_BYTES_IN]        <= valid_s1 ? COUNT_STEP_BITS'(count_s1) : '0;
      ingress_counts[COUNT_OVERSIZE]        <= COUNT_STEP_BITS'(valid_s1 && cut_event_s1);
      ingress_counts[COUNT_PROTOCOL_FAULTS] <= COUNT_STEP_BITS'(valid_s1 && fault_s1);
      ingress_counts[COUNT_SEQUENCE_GAPS]   <= COUNT_STEP_BITS'(gap_event);
      ingress_causes                        <= '0;
      ingress_causes[CAUSE_PROTOCOL_FAULT]  <= valid_s1 && fault_s1;
    end
  end

endmodule
