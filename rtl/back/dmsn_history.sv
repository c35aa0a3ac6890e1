// ============================================================================
// dmsn_history.sv : payload line ring and packet table
// ============================================================================

module dmsn_history
  import dmsn_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 ingress_history_tail_valid,
    input  line_t                                ingress_history_tail_line,
    input  line_data_t                           ingress_history_tail_data,
    input  logic                                 ingress_history_write_valid,
    input  history_write_t                       ingress_history_write,
    input  logic                                 ingress_history_start_valid,
    input  tag_t                                 ingress_history_start_tag,
    input  packet_info_t                         ingress_history_start_info,
    input  logic                                 ingress_history_end_valid,
    input  tag_t                                 ingress_history_end_tag,
    input  packet_end_t                          ingress_history_end_info,
    input  logic                                 compare_history_valid,
    input  tag_t                                 compare_history_tag,
    input  pos_t                                 compare_history_end_pos,
    output line_data_t                           history_compare_window,
    output packet_info_t                         history_compare_info,
    input  tag_t                                 release_history_info_tag,
    output packet_entry_t                        history_release_info,
    input  logic                                 release_history_read_valid,
    input  line_t                                release_history_read_line,
    input  logic           [BEAT_INDEX_BITS-1:0] release_history_read_beat,
    output beat_data_t                           history_release_read_data
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // Lines alternate between two halves of BEATS_PER_LINE banks each, so any
  // 64 bytes of the ring fall in distinct banks.
  localparam int BANKS = 2 * BEATS_PER_LINE;
  localparam int BANK_BITS = $clog2(BANKS);
  localparam int BANK_ROWS = HISTORY_LINES / 2;
  localparam int BANK_ROW_BITS = $clog2(BANK_ROWS);
  localparam int RING_BYTE_BITS = LINE_BITS + 6;
  localparam int SPAN_BYTES = 2 * LINE_BYTES;
  localparam int SPAN_SHIFT_BITS = $clog2(SPAN_BYTES);
  localparam int WORDS = HISTORY_LINES * BEATS_PER_LINE;

  typedef logic [BANK_ROW_BITS-1:0] bank_row_t;
  typedef logic [RING_BYTE_BITS-1:0] ring_byte_t;
  typedef logic [BEAT_BITS-1:0] word_t;

  localparam logic [BANKS-1:0] FIRST_BANK = 1;

  // The read pipelines below are built for these figures
  if (HISTORY_WINDOW_LATENCY != 3 || HISTORY_INFO_LATENCY != 1 || HISTORY_BEAT_LATENCY != 2)
  begin : g_latency_check
    $error("history read latencies differ from the pipeline");
  end

  // ==========================================================================
  // Packet table
  // ==========================================================================

  packet_info_t                                      window_info;
  packet_info_t                                      release_info;
  logic         [     1:0][$bits(packet_info_t)-1:0] info_read_data;
  packet_end_t                                       release_closing;
  logic         [TAGS-1:0]                           ended_q;
  logic                                              release_ended_q;

  dmsn_ram_2r1w #(
      .DEPTH(TAGS),
      .WIDTH($bits(packet_info_t))
  ) u_info_ram (
      .clk          (clk),
      .write_enable (ingress_history_start_valid),
      .write_address(ingress_history_start_tag),
      .write_data   (ingress_history_start_info),
      .read_enable  ({1'b1, compare_history_valid}),
      .read_address ({release_history_info_tag, compare_history_tag}),
      .read_data    (info_read_data)
  );

  dmsn_ram_1r1w #(
      .DEPTH(TAGS),
      .WIDTH($bits(packet_end_t))
  ) u_end_ram (
      .clk          (clk),
      .write_enable (ingress_history_end_valid),
      .write_address(ingress_history_end_tag),
      .write_data   (ingress_history_end_info),
      .read_enable  (1'b1),
      .read_address (release_history_info_tag),
      .read_data    (release_closing)
  );

  // A one-beat packet starts and ends in the same cycle, so the end wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_q <= '0;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (ingress_history_end_valid && (ingress_history_end_tag == tag_t'(tag))) begin
          ended_q[tag] <= 1'b1;
        end else if (ingress_history_start_valid
                     && (ingress_history_start_tag == tag_t'(tag))) begin
          ended_q[tag] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_ended_q <= 1'b0;
    end else begin
      release_ended_q <= ended_q[release_history_info_tag];
    end
  end

  assign window_info = info_read_data[0];
  assign release_info = info_read_data[1];
  assign history_release_info.info = release_info;
  assign history_release_info.ended = release_ended_q;
  assign history_release_info.closing = release_closing;

  // ==========================================================================
  // Bank writes
  // ==========================================================================

  // A tail line takes every bank of its half. A payload beat that falls in
  // that half in the same cycle waits one cycle in the held register and is
  // written next to the following beat, which always lands in another bank.
  // The release copy is written at once, so only window reads, which come
  // many cycles after the write, see the delay.
  logic                       held_valid_q;
  history_write_t             held_write_q;
  logic                       beat_blocked;
  logic           [BANKS-1:0] bank_tail_write;
  logic           [BANKS-1:0] bank_held_write;
  logic           [BANKS-1:0] bank_beat_write;
  logic           [BANKS-1:0] held_bank_select;
  logic           [BANKS-1:0] beat_bank_select;

  assign beat_blocked = ingress_history_write_valid && ingress_history_tail_valid
                      && (ingress_history_write.line[0] == ingress_history_tail_line[0]);
  assign held_bank_select = FIRST_BANK << {held_write_q.line[0], held_write_q.beat};
  assign beat_bank_select = FIRST_BANK
                         << {ingress_history_write.line[0], ingress_history_write.beat};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= beat_blocked;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_blocked) begin
      held_write_q <= ingress_history_write;
    end
  end

  // ==========================================================================
  // Window reads
  // ==========================================================================

  logic                                              window_valid_s1;
  pos_t                                              window_end_pos_s1;
  logic                                              window_valid_s2;
  logic         [SPAN_SHIFT_BITS-1:0]                window_shift_s2;
  packet_info_t                                      window_info_s2;
  ring_byte_t                                        window_start;
  bank_row_t                                         window_row;
  bank_row_t                                         window_row_next;
  logic         [      BANK_BITS-1:0]                window_bank;
  logic         [          BANKS-1:0]                bank_wraps;
  logic         [          BANKS-1:0][BEAT_BITS-1:0] bank_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_s1 <= 1'b0;
      window_valid_s2 <= 1'b0;
    end else begin
      window_valid_s1 <= compare_history_valid;
      window_valid_s2 <= window_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (compare_history_valid) begin
      window_end_pos_s1 <= compare_history_end_pos;
    end
  end

  // Stage 1: the packet's first line is back from the table. The byte before
  // the window is first_line * 64 + end_pos, so the window starts one later.
  assign window_start = {window_info.first_line, 6'd0} + ring_byte_t'(window_end_pos_s1)
                      + ring_byte_t'(1);
  assign window_row = window_start[RING_BYTE_BITS-1-:BANK_ROW_BITS];
  assign window_row_next = window_row + 1'b1;
  assign window_bank = window_start[SPAN_SHIFT_BITS-1-:BANK_BITS];

  // Banks below the start bank hold the words of the following row
  assign bank_wraps = (FIRST_BANK << window_bank) - FIRST_BANK;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic      write_enable;
    bank_row_t write_row;
    word_t     write_data;
    bank_row_t read_row;

    // Tail first, then the held beat, then the incoming beat
    assign bank_tail_write[bank] = ingress_history_tail_valid
        && (ingress_history_tail_line[0] == (bank >= BEATS_PER_LINE));
    assign bank_held_write[bank] = held_valid_q && held_bank_select[bank];
    assign bank_beat_write[bank] = ingress_history_write_valid && !beat_blocked
        && beat_bank_select[bank];
    assign write_enable = bank_tail_write[bank] || bank_held_write[bank] || bank_beat_write[bank];

    always_comb begin
      if (bank_tail_write[bank]) begin
        write_row = ingress_history_tail_line[LINE_BITS-1:1];
        write_data = word_t'(ingress_history_tail_data[(bank%BEATS_PER_LINE)*BEAT_BYTES+:BEAT_BYTES]);
      end else if (bank_held_write[bank]) begin
        write_row  = held_write_q.line[LINE_BITS-1:1];
        write_data = word_t'(held_write_q.data);
      end else begin
        write_row  = ingress_history_write.line[LINE_BITS-1:1];
        write_data = word_t'(ingress_history_write.data);
      end
    end

    assign read_row = bank_wraps[bank] ? window_row_next : window_row;

    dmsn_ram_1r1w #(
        .DEPTH(BANK_ROWS),
        .WIDTH(BEAT_BITS)
    ) u_bank (
        .clk          (clk),
        .write_enable (write_enable),
        .write_address(write_row),
        .write_data   (write_data),
        .read_enable  (window_valid_s1),
        .read_address (read_row),
        .read_data    (bank_data[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (window_valid_s1) begin
      window_shift_s2 <= window_start[SPAN_SHIFT_BITS-1:0];
      window_info_s2  <= window_info;
    end
  end

  // Stage 2: rotate the two lines of bank words to the window's first byte
  logic       [2*BANKS*BEAT_BITS-1:0] window_doubled;
  line_data_t                         window_bytes;

  assign window_doubled = {bank_data, bank_data};
  assign window_bytes   = line_data_t'(window_doubled[8*window_shift_s2+:8*LINE_BYTES]);

  always_ff @(posedge clk) begin
    if (window_valid_s2) begin
      history_compare_window <= window_bytes;
      history_compare_info   <= window_info_s2;
    end
  end

  // ==========================================================================
  // Release beat copy
  // ==========================================================================

  // Release reads payload only, so its copy takes the beat writes alone
  word_t release_data;
  logic  release_read_valid_q;

  dmsn_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(BEAT_BITS)
  ) u_release_copy (
      .clk          (clk),
      .write_enable (ingress_history_write_valid),
      .write_address({ingress_history_write.line, ingress_history_write.beat}),
      .write_data   (word_t'(ingress_history_write.data)),
      .read_enable  (release_history_read_valid),
      .read_address ({release_history_read_line, release_history_read_beat}),
      .read_data    (release_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_read_valid_q <= 1'b0;
    end else begin
      release_read_valid_q <= release_history_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (release_read_valid_q) begin
      history_release_read_data <= beat_data_t'(release_data);
    end
  end

endmodule
