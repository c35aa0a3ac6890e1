// ============================================================================
// dmsn_egress.sv : payload cut-through, report beats and release
// ============================================================================

module dmsn_egress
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
    output counter_steps_t release_counts,

    // Report slot from the reorder buffer
    input  logic                          reorder_egress_report_valid,
    input  match_count_t                  reorder_egress_report_count,
    input  logic                          reorder_egress_report_overflow,
    input  logic                          reorder_egress_report_scan_error,
    input  logic                          reorder_egress_report_raised,
    input  tag_t                          reorder_egress_report_tag,
    input  sig_t         [REPORT_CAP-1:0] reorder_egress_report_sig,
    input  pos_t         [REPORT_CAP-1:0] reorder_egress_report_end,
    input  logic                          release_egress_report_policed,
    output logic                          egress_reorder_report_done
);

  // The ingress pulses are delayed before they enable reads, which leaves the
  // history time to take the matching table and line writes.
  localparam int START_DELAY = 3;
  localparam int WRITTEN_DELAY = 3;

  localparam int OUT_DEPTH = 8;
  localparam int OUT_COUNT_BITS = $clog2(OUT_DEPTH + 1);
  localparam int LIVE_BITS = TAG_BITS + 1;
  localparam int AVAILABLE_BITS = $clog2(HISTORY_LINES * BEATS_PER_LINE + 1);
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int WORD_BYTES = 4;
  localparam int WORDS_PER_BEAT = BEAT_BYTES / WORD_BYTES;
  localparam int WORD_SHIFT = $clog2(WORDS_PER_BEAT);
  localparam int HEADER_WORDS = REPORT_HEADER_BYTES / WORD_BYTES;
  localparam int REPORT_WORDS = HEADER_WORDS + REPORT_CAP;
  localparam int REPORT_BEATS = (REPORT_WORDS + WORDS_PER_BEAT - 1) / WORDS_PER_BEAT;
  localparam int REPORT_BEAT_BITS = (REPORT_BEATS > 1) ? $clog2(REPORT_BEATS) : 1;
  localparam int IMAGE_WORDS = (1 << REPORT_BEAT_BITS) * WORDS_PER_BEAT;
  localparam int WORD_COUNT_BITS = $clog2(REPORT_WORDS + 1);
  localparam int LINE_COUNT_BITS = LINE_BITS + 1;
  localparam logic [LENGTH_BITS-1:0] BEAT_ROUND = LENGTH_BITS'(BEAT_BYTES - 1);
  localparam logic [LENGTH_BITS:0] LINE_ROUND = (LENGTH_BITS + 1)'(2 * LINE_BYTES - 1);
  localparam logic [BEAT_COUNT_BITS-1:0] FULL_BEAT = BEAT_COUNT_BITS'(BEAT_BYTES);
  localparam logic [BEAT_INDEX_BITS-1:0] LAST_BEAT_INDEX = BEAT_INDEX_BITS'(BEATS_PER_LINE - 1);
  localparam logic [WORD_COUNT_BITS-1:0] HEADER_WORD_COUNT = WORD_COUNT_BITS'(HEADER_WORDS);
  localparam logic [WORD_COUNT_BITS-1:0] WORD_MASK = WORD_COUNT_BITS'(WORDS_PER_BEAT - 1);
  localparam match_count_t ONE_MATCH = MATCH_COUNT_BITS'(1'b1);

  typedef struct packed {
    beat_data_t                 data;
    logic [BEAT_BYTES-1:0]      keep;
    logic                       last;
    tuser_out_t                 user;
    logic [BEAT_COUNT_BITS-1:0] bytes;
  } out_beat_t;

  typedef struct packed {
    logic      read;
    out_beat_t beat;
  } pipe_beat_t;

  typedef struct packed {
    gen_t                       generation;
    logic [LINE_COUNT_BITS-1:0] lines;
    match_count_t               count;
    logic                       overflow;
  } sent_packet_t;

  localparam int OUT_BEAT_BITS = $bits(out_beat_t);
  localparam int SENT_BITS = $bits(sent_packet_t);

  function automatic logic [BEAT_BYTES-1:0] keep_mask(input logic [BEAT_COUNT_BITS-1:0] bytes);
    logic [BEAT_BYTES-1:0] mask;
    for (int index = 0; index < BEAT_BYTES; index++) begin
      mask[index] = (BEAT_COUNT_BITS'(unsigned'(index)) < bytes);
    end
    return mask;
  endfunction

  // ==========================================================================
  // Ingress progress
  // ==========================================================================

  logic [  START_DELAY-1:0] start_delay_q;
  logic [WRITTEN_DELAY-1:0] written_delay_q;
  logic                     start_seen;
  logic                     written_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_delay_q   <= '0;
      written_delay_q <= '0;
    end else begin
      start_delay_q   <= {start_delay_q[START_DELAY-2:0], ingress_release_start};
      written_delay_q <= {written_delay_q[WRITTEN_DELAY-2:0], ingress_release_beat_written};
    end
  end

  assign start_seen   = start_delay_q[START_DELAY-1];
  assign written_seen = written_delay_q[WRITTEN_DELAY-1];

  // ==========================================================================
  // Head packet
  // ==========================================================================

  // The head packet is read from the history while the packet before it
  // sends its report. Once the head's end is taken the packet table port
  // moves on to the next tag, so that packet is captured without a bubble.
  tag_t                           info_tag_q;
  logic                           info_settled_q;
  tag_t                           head_tag_q;
  logic                           head_valid_q;
  logic      [     LIVE_BITS-1:0] live_q;
  logic      [     LIVE_BITS-1:0] pending_q;
  logic      [AVAILABLE_BITS-1:0] available_q;
  gen_t                           generation_q;
  logic                           first_match_q;
  logic                           gap_q;
  logic                           held_q;
  tuser_in_t                      user_q;
  logic                           capture;
  logic                           take_end;
  logic                           read_go;
  logic                           report_go;
  logic                           report_setup;
  logic                           report_finish;
  logic                           report_active_q;
  logic                           tag_free;
  logic                           ended_q;

  assign release_history_info_tag = info_tag_q;
  assign capture = !head_valid_q && (pending_q != '0) && info_settled_q;
  assign take_end = info_settled_q && history_release_info.ended
      && (capture || (head_valid_q && !ended_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_tag_q     <= '0;
      info_settled_q <= 1'b0;
      head_valid_q   <= 1'b0;
      ended_q        <= 1'b0;
    end else begin
      info_settled_q <= !take_end;
      if (take_end) begin
        info_tag_q <= info_tag_q + 1'b1;
      end
      if (capture || report_setup) begin
        head_valid_q <= capture;
      end
      if (capture || take_end) begin
        ended_q <= take_end;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      head_tag_q    <= info_tag_q;
      generation_q  <= history_release_info.info.generation;
      first_match_q <= history_release_info.info.first_match_mode;
      gap_q         <= history_release_info.info.gap;
      held_q        <= history_release_info.info.held;
      user_q        <= history_release_info.info.user;
    end
  end

  // Live and uncaptured packets, written beats not yet read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q      <= '0;
      pending_q   <= '0;
      available_q <= '0;
    end else begin
      if (ingress_release_start != tag_free) begin
        live_q <= ingress_release_start ? live_q + 1'b1 : live_q - 1'b1;
      end
      if (start_seen != capture) begin
        pending_q <= start_seen ? pending_q + 1'b1 : pending_q - 1'b1;
      end
      if (written_seen != read_go) begin
        available_q <= written_seen ? available_q + 1'b1 : available_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Packet end
  // ==========================================================================

  logic                          oversize_q;
  length_t                       length_q;
  length_t                       total_q;
  length_t                       total_less_one_q;
  logic    [LINE_COUNT_BITS-1:0] lines_q;
  logic    [BEAT_COUNT_BITS-1:0] last_bytes_q;
  length_t                       length_in;
  logic    [      LENGTH_BITS:0] lines_rounded;
  length_t                       total_rounded;
  length_t                       total_less_one;

  assign length_in = history_release_info.closing.length;
  assign total_rounded = length_in + BEAT_ROUND;
  assign total_less_one = length_in - 1'b1;
  assign lines_rounded = {1'b0, length_in} + LINE_ROUND;

  always_ff @(posedge clk) begin
    if (take_end) begin
      oversize_q <= history_release_info.closing.oversize;
      length_q <= length_in;
      total_q <= total_rounded >> BEAT_SHIFT;
      total_less_one_q <= total_less_one >> BEAT_SHIFT;
      lines_q <= LINE_COUNT_BITS'(lines_rounded >> $clog2(LINE_BYTES));
      last_bytes_q     <= (length_in[BEAT_SHIFT-1:0] == '0) ? FULL_BEAT
                                                            : BEAT_COUNT_BITS'(length_in[BEAT_SHIFT-1:0]);
    end
  end

  // ==========================================================================
  // Payload reads
  // ==========================================================================

  length_t                          issued_q;
  line_t                            line_q;
  logic       [BEAT_INDEX_BITS-1:0] beat_q;
  logic       [ OUT_COUNT_BITS-1:0] credit_q;
  logic                             payload_done;
  logic                             payload_last;
  logic                             out_pop;
  pipe_beat_t                       payload_beat;

  assign payload_done = ended_q && (issued_q == total_q);
  assign payload_last = ended_q && (issued_q == total_less_one_q);

  // Without the end in the packet table a beat is sent only when a later
  // beat is written, so eos is never missed on the last one.
  assign read_go = head_valid_q && !report_active_q && !payload_done && (available_q != '0)
      && (credit_q != '0) && (ended_q || (available_q > AVAILABLE_BITS'(1'b1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else if (capture || read_go) begin
      issued_q <= capture ? '0 : issued_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      line_q <= history_release_info.info.first_line + 1'b1;
      beat_q <= '0;
    end else if (read_go) begin
      beat_q <= (beat_q == LAST_BEAT_INDEX) ? '0 : beat_q + 1'b1;
      if (beat_q == LAST_BEAT_INDEX) begin
        line_q <= line_q + 1'b1;
      end
    end
  end

  always_comb begin
    payload_beat = '0;
    payload_beat.read = 1'b1;
    payload_beat.beat.keep = payload_last ? keep_mask(last_bytes_q) : '1;
    payload_beat.beat.bytes = payload_last ? last_bytes_q : FULL_BEAT;
    payload_beat.beat.user.fields = user_q;
    payload_beat.beat.user.fields.eos = payload_last;
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  logic         [                31:0]       header_q;
  logic         [      REPORT_CAP-1:0][31:0] entry_q;
  match_count_t                              count_out_q;
  logic                                      overflow_out_q;
  logic         [REPORT_BEAT_BITS-1:0]       report_index_q;
  logic         [REPORT_BEAT_BITS-1:0]       report_last_q;
  logic         [      BEAT_BYTES-1:0]       report_keep_q;
  match_count_t                              count_out;
  logic                                      overflow_out;
  logic         [ WORD_COUNT_BITS-1:0]       report_words;
  logic         [ WORD_COUNT_BITS-1:0]       report_words_less_one;
  logic         [ BEAT_COUNT_BITS-1:0]       last_bytes;
  logic         [     IMAGE_WORDS-1:0][31:0] report_image;
  pipe_beat_t                                report_beat;
  logic                                      report_last;
  tuser_in_t                                 report_user_q;
  gen_t                                      report_generation_q;
  logic         [ LINE_COUNT_BITS-1:0]       report_lines_q;

  // First-match mode keeps the first entry and flags any others
  assign count_out = (first_match_q && (reorder_egress_report_count > ONE_MATCH)) ?
      ONE_MATCH : reorder_egress_report_count;
  assign overflow_out = reorder_egress_report_overflow
      || (first_match_q && (reorder_egress_report_count > ONE_MATCH));
  assign report_words = HEADER_WORD_COUNT + WORD_COUNT_BITS'(count_out);
  assign report_words_less_one = report_words - 1'b1;
  assign last_bytes = BEAT_COUNT_BITS'({(report_words_less_one & WORD_MASK) + 1'b1, 2'b00});

  // The header is built in the cycle of the last payload read
  assign report_setup = head_valid_q && !report_active_q && reorder_egress_report_valid
      && (payload_done || (read_go && payload_last));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_active_q <= 1'b0;
    end else if (report_setup || report_finish) begin
      report_active_q <= report_setup;
    end
  end

  always_ff @(posedge clk) begin
    if (report_setup) begin
      header_q <= {
        2'b00,
        length_q,
        2'b00,
        release_egress_report_policed,
        held_q,
        oversize_q,
        reorder_egress_report_scan_error,
        gap_q,
        overflow_out,
        3'b000,
        count_out
      };
      for (int entry = 0; entry < REPORT_CAP; entry++) begin
        entry_q[entry] <= (MATCH_COUNT_BITS'(unsigned'(entry)) < count_out) ?
            {2'b00, reorder_egress_report_end[entry], reorder_egress_report_sig[entry]} : '0;
      end
      count_out_q <= count_out;
      overflow_out_q <= overflow_out;
      report_last_q <= REPORT_BEAT_BITS'(report_words_less_one >> WORD_SHIFT);
      report_keep_q <= keep_mask(last_bytes);
      report_user_q <= user_q;
      report_generation_q <= generation_q;
      report_lines_q <= lines_q;
    end
  end

  always_comb begin
    report_image = '0;
    report_image[0] = header_q;
    report_image[2] = report_generation_q[31:0];
    report_image[3] = report_generation_q[63:32];
    for (int entry = 0; entry < REPORT_CAP; entry++) begin
      report_image[HEADER_WORDS+entry] = entry_q[entry];
    end
  end

  assign report_go = report_active_q && (credit_q != '0);
  assign report_last = (report_index_q == report_last_q);
  assign report_finish = report_go && report_last;
  // The report is copied out at setup, so its slot goes back at once
  assign egress_reorder_report_done = report_setup;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_index_q <= '0;
    end else if (report_go) begin
      report_index_q <= report_last ? '0 : report_index_q + 1'b1;
    end
  end

  always_comb begin
    report_beat = '0;
    report_beat.beat.data = beat_data_t'(report_image[int'(report_index_q)*WORDS_PER_BEAT+:WORDS_PER_BEAT]);
    report_beat.beat.keep = report_last ? report_keep_q : '1;
    report_beat.beat.last = report_last;
    report_beat.beat.user.report = 1'b1;
    report_beat.beat.user.fields = report_user_q;
    report_beat.beat.user.fields.eos = 1'b0;
  end

  // ==========================================================================
  // Read pipe
  // ==========================================================================

  // Report beats take the same pipe as payload reads to keep beat order.
  // When no read is in flight they are loaded straight into its last stage.
  logic       [HISTORY_BEAT_LATENCY:0] pipe_valid_q;
  pipe_beat_t                          pipe_q         [HISTORY_BEAT_LATENCY+1];
  logic                                issue;
  logic                                report_bypass;
  out_beat_t                           out_push_beat;
  logic                                out_push_ready;
  out_beat_t                           out_beat;
  logic                                out_valid;
  logic       [    OUT_COUNT_BITS-1:0] out_count;

  assign issue = read_go || report_go;
  assign report_bypass = report_go && (pipe_valid_q[HISTORY_BEAT_LATENCY-1:0] == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[HISTORY_BEAT_LATENCY-1:0], issue && !report_bypass};
      if (report_bypass) begin
        pipe_valid_q[HISTORY_BEAT_LATENCY] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue && !report_bypass) begin
      pipe_q[0] <= read_go ? payload_beat : report_beat;
    end
    if (read_go) begin
      release_history_read_line <= line_q;
      release_history_read_beat <= beat_q;
    end
  end

  for (genvar stage = 1; stage < HISTORY_BEAT_LATENCY; stage++) begin : g_pipe_stage
    always_ff @(posedge clk) begin
      if (pipe_valid_q[stage-1]) begin
        pipe_q[stage] <= pipe_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_valid_q[HISTORY_BEAT_LATENCY-1] || report_bypass) begin
      pipe_q[HISTORY_BEAT_LATENCY] <= report_bypass ? report_beat : pipe_q[HISTORY_BEAT_LATENCY-1];
    end
  end

  assign release_history_read_valid = pipe_valid_q[0] && pipe_q[0].read;

  always_comb begin
    out_push_beat = pipe_q[HISTORY_BEAT_LATENCY].beat;
    if (pipe_q[HISTORY_BEAT_LATENCY].read) begin
      out_push_beat.data = history_release_read_data;
    end
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================

  // Credits cover the read pipe as well as the queue, so a read is issued
  // only when its beat has a place to land.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= OUT_COUNT_BITS'(OUT_DEPTH);
    end else if (issue != out_pop) begin
      credit_q <= issue ? credit_q - 1'b1 : credit_q + 1'b1;
    end
  end

  dmsn_fifo #(
      .WIDTH(OUT_BEAT_BITS),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pipe_valid_q[HISTORY_BEAT_LATENCY]),
      .push_ready(out_push_ready),
      .push_data (out_push_beat),
      .pop_valid (out_valid),
      .pop_ready (m_axis_tready),
      .pop_data  (out_beat),
      .count     (out_count)
  );

  assign out_pop = out_valid && m_axis_tready;
  assign m_axis_tvalid = out_valid;
  assign m_axis_tdata = BEAT_BITS'(out_beat.data);
  assign m_axis_tkeep = out_beat.keep;
  assign m_axis_tlast = out_beat.last;
  assign m_axis_tuser = out_beat.user;

  // ==========================================================================
  // Release
  // ==========================================================================

  sent_packet_t                        sent_push;
  sent_packet_t                        sent_head;
  logic                                sent_valid;
  logic                                sent_push_ready;
  logic           [OUT_COUNT_BITS-1:0] sent_count;
  counter_steps_t                      counts_next;

  assign sent_push = '{
          generation: report_generation_q,
          lines: report_lines_q,
          count: count_out_q,
          overflow: overflow_out_q
      };

  // Packets whose report is issued but not yet sent, oldest first
  dmsn_fifo #(
      .WIDTH(SENT_BITS),
      .DEPTH(OUT_DEPTH)
  ) u_sent (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(report_finish),
      .push_ready(sent_push_ready),
      .push_data (sent_push),
      .pop_valid (sent_valid),
      .pop_ready (tag_free),
      .pop_data  (sent_head),
      .count     (sent_count)
  );

  assign tag_free = out_pop && out_beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_ingress_tag_free         <= 1'b0;
      release_ingress_lines_free_valid <= 1'b0;
    end else begin
      release_ingress_tag_free         <= tag_free;
      release_ingress_lines_free_valid <= tag_free;
    end
  end

  // Ingress charged the largest report, or the header alone when the packet
  // raised no candidate, and is told the real size of the others
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_ingress_settle_valid <= 1'b0;
    end else begin
      release_ingress_settle_valid <= report_setup && reorder_egress_report_raised;
    end
  end

  always_ff @(posedge clk) begin
    if (report_setup) begin
      release_ingress_settle_tag <= reorder_egress_report_tag;
      release_ingress_settle_beats <= REPORT_CHARGE_BITS'(report_words_less_one >> WORD_SHIFT) + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_free) begin
      release_ingress_lines_free_count <= sent_head.lines;
    end
  end

  // Counter steps
  always_comb begin
    counts_next = '0;
    counts_next[COUNT_PACKETS_OUT] = COUNT_STEP_BITS'(tag_free);
    counts_next[COUNT_BYTES_OUT] = out_pop ? COUNT_STEP_BITS'(out_beat.bytes) : '0;
    counts_next[COUNT_MATCHES] = tag_free ? COUNT_STEP_BITS'(sent_head.count) : '0;
    counts_next[COUNT_REPORT_OVERFLOWS] = COUNT_STEP_BITS'(tag_free && sent_head.overflow);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_counts <= '0;
    end else begin
      release_counts <= counts_next;
    end
  end

  // ==========================================================================
  // Oldest generation
  // ==========================================================================

  // While a new head's table entry is still on its way the last value is
  // held, which is never above the head's own generation.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_regs_oldest_gen <= '0;
    end else if (sent_valid) begin
      release_regs_oldest_gen <= sent_head.generation;
    end else if (report_active_q) begin
      release_regs_oldest_gen <= report_generation_q;
    end else if (head_valid_q) begin
      release_regs_oldest_gen <= generation_q;
    end else if (live_q == '0) begin
      release_regs_oldest_gen <= command_release_current_gen;
    end
  end

endmodule
