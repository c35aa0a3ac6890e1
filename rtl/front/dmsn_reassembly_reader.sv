// ============================================================================
// dmsn_reassembly_reader.sv : release reader of held segment lists
// ============================================================================

module dmsn_reassembly_reader
  import dmsn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entry to read
    input logic             start_valid,
    input held_descriptor_t start_first,
    input held_descriptor_t start_last,
    input logic             start_fill,

    // Descriptor RAMs
    output logic             descriptor_read_enable,
    output held_descriptor_t descriptor_read_address,
    input  tuser_in_t        descriptor_user,
    input  length_t          descriptor_length,
    input  logic             descriptor_cut,
    input  held_line_t       descriptor_first_line,
    input  held_descriptor_t descriptor_next,

    // Line buffer and line links
    output logic                                            buffer_read_enable,
    output logic       [HELD_LINE_BITS+BEAT_INDEX_BITS-1:0] buffer_read_address,
    input  beat_data_t                                      buffer_read_data,
    output logic                                            link_read_enable,
    output held_line_t                                      link_read_address,
    input  held_line_t                                      link_read_data,

    // Freed storage
    output logic             line_free_valid,
    output held_line_t       line_free_index,
    output logic             descriptor_free_valid,
    output held_descriptor_t descriptor_free_index,

    // Released beats
    output logic          release_valid,
    output release_beat_t release_beat,
    input  logic          release_ready,
    output logic          release_done
);

  // Three output entries would keep one beat a cycle. The FIFO checker's
  // range assertion is constant at a depth one below a power of two, which
  // lint refuses, so four are used.
  localparam int QUEUE_DEPTH = 2;
  localparam int OUTPUT_DEPTH = 4;
  localparam int QUEUE_COUNT_BITS = $clog2(QUEUE_DEPTH + 1);
  localparam int OUTPUT_COUNT_BITS = $clog2(OUTPUT_DEPTH + 1);

  typedef logic [BEAT_INDEX_BITS-1:0] beat_index_t;
  typedef logic [QUEUE_COUNT_BITS-1:0] queue_count_t;
  typedef logic [OUTPUT_COUNT_BITS-1:0] output_count_t;

  localparam length_t BEAT_LENGTH = length_t'(BEAT_BYTES);
  localparam length_t LINE_LENGTH = length_t'(LINE_BYTES);
  localparam beat_index_t LAST_BEAT_INDEX = beat_index_t'(BEATS_PER_LINE - 1);
  localparam queue_count_t QUEUE_SLOTS = queue_count_t'(QUEUE_DEPTH);
  localparam output_count_t OUTPUT_SLOTS = output_count_t'(OUTPUT_DEPTH);

  typedef struct packed {
    tuser_in_t        user;
    length_t          length;
    logic             cut;
    held_line_t       first_line;
    held_descriptor_t descriptor;
    logic             last_segment;
  } segment_t;

  typedef struct packed {
    logic [BEAT_BYTES-1:0] keep;
    logic                  last;
    logic                  cut;
    tuser_in_t             user;
    logic                  done;
  } output_meta_t;

  typedef struct packed {
    release_beat_t beat;
    logic          done;
  } output_beat_t;

  // ==========================================================================
  // Descriptor fetch
  // ==========================================================================

  // The next descriptor's address comes from the link read with this one, so
  // a fetch is issued every other cycle. Ingress withholds at least two
  // cycles after every last beat, so this keeps up with one-beat segments.
  logic             fetch_active_q;
  logic             fetch_wait_q;
  logic             fetch_last_q;
  held_descriptor_t fetch_address_q;
  held_descriptor_t fetch_final_q;
  logic             fill_q;
  logic             fetch_issue;
  logic             queue_push_ready;
  logic             queue_pop_valid;
  logic             queue_pop;
  segment_t         queue_push_data;
  segment_t         queue_head;
  queue_count_t     queue_count;

  assign fetch_issue = fetch_active_q && !fetch_wait_q && (queue_count < QUEUE_SLOTS);
  assign descriptor_read_enable = fetch_issue;
  assign descriptor_read_address = fetch_address_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_active_q <= 1'b0;
      fetch_wait_q   <= 1'b0;
    end else begin
      fetch_wait_q <= fetch_issue;
      if (start_valid) begin
        fetch_active_q <= 1'b1;
      end else if (fetch_issue && (fetch_address_q == fetch_final_q)) begin
        fetch_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      fetch_address_q <= start_first;
      fetch_final_q   <= start_last;
      fill_q          <= start_fill;
    end else if (fetch_wait_q) begin
      fetch_address_q <= descriptor_next;
    end
    if (fetch_issue) begin
      fetch_last_q <= (fetch_address_q == fetch_final_q);
    end
  end

  assign queue_push_data.user = descriptor_user;
  assign queue_push_data.length = descriptor_length;
  assign queue_push_data.cut = descriptor_cut;
  assign queue_push_data.first_line = descriptor_first_line;
  assign queue_push_data.descriptor = fetch_address_q;
  assign queue_push_data.last_segment = fetch_last_q;

  dmsn_fifo #(
      .WIDTH($bits(segment_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_segment_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fetch_wait_q),
      .push_ready(queue_push_ready),
      .push_data (queue_push_data),
      .pop_valid (queue_pop_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_head),
      .count     (queue_count)
  );

  // ==========================================================================
  // Beat walk
  // ==========================================================================

  logic                              walk_valid_q;
  tuser_in_t                         walk_user_q;
  logic                              walk_cut_q;
  logic                              walk_last_segment_q;
  held_descriptor_t                  walk_descriptor_q;
  length_t                           walk_remaining_q;
  held_line_t                        walk_line_q;
  beat_index_t                       walk_beat_q;
  held_line_t                        link_q;
  logic                              link_landing_q;
  logic                              landing_q;
  output_meta_t                      landing_meta_q;
  output_count_t                     output_count;
  logic                              output_room;
  logic                              issue;
  logic                              last_beat;
  logic                              has_bytes;
  logic                              line_done;
  held_line_t                        next_line;
  logic             [BEAT_BYTES-1:0] keep;

  // Room counts the beat still in the RAM read, so no late ready term is used
  assign output_room = (output_count + output_count_t'(landing_q)) < OUTPUT_SLOTS;
  assign issue = walk_valid_q && output_room;
  assign last_beat = (walk_remaining_q <= BEAT_LENGTH);
  assign has_bytes = (walk_remaining_q != '0);
  assign line_done = last_beat || (walk_beat_q == LAST_BEAT_INDEX);
  assign queue_pop = queue_pop_valid && (!walk_valid_q || (issue && last_beat));
  assign next_line = link_landing_q ? link_read_data : link_q;

  always_comb begin
    for (int index = 0; index < BEAT_BYTES; index++) begin
      keep[index] = (walk_remaining_q > length_t'(index));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q   <= 1'b0;
      link_landing_q <= 1'b0;
      landing_q      <= 1'b0;
    end else begin
      if (queue_pop) begin
        walk_valid_q <= 1'b1;
      end else if (issue && last_beat) begin
        walk_valid_q <= 1'b0;
      end
      link_landing_q <= link_read_enable;
      landing_q      <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      walk_user_q         <= queue_head.user;
      walk_cut_q          <= queue_head.cut;
      walk_last_segment_q <= queue_head.last_segment;
      walk_descriptor_q   <= queue_head.descriptor;
      walk_remaining_q    <= queue_head.length;
      walk_line_q         <= queue_head.first_line;
      walk_beat_q         <= '0;
    end else if (issue) begin
      walk_remaining_q <= walk_remaining_q - BEAT_LENGTH;
      walk_beat_q      <= walk_beat_q + 1'b1;
      if (walk_beat_q == LAST_BEAT_INDEX) begin
        walk_line_q <= next_line;
      end
    end
    if (link_landing_q) begin
      link_q <= link_read_data;
    end
  end

  // The link is read with the first beat of a line and lands before the last
  assign buffer_read_enable = issue && has_bytes;
  assign buffer_read_address = {walk_line_q, walk_beat_q};
  assign link_read_enable = issue && (walk_beat_q == '0) && (walk_remaining_q > LINE_LENGTH);
  assign link_read_address = walk_line_q;

  assign line_free_valid = issue && has_bytes && line_done;
  assign line_free_index = walk_line_q;
  assign descriptor_free_valid = issue && last_beat;
  assign descriptor_free_index = walk_descriptor_q;

  // ==========================================================================
  // Output queue
  // ==========================================================================

  logic         output_push_ready;
  logic         output_pop_valid;
  output_beat_t output_push_data;
  output_beat_t output_head;
  wire          push_ready_unused;

  always_ff @(posedge clk) begin
    if (issue) begin
      landing_meta_q.keep <= keep;
      landing_meta_q.last <= last_beat;
      landing_meta_q.cut  <= last_beat && walk_cut_q;
      landing_meta_q.user <= walk_user_q;
      landing_meta_q.done <= last_beat && walk_last_segment_q;
    end
  end

  always_comb begin
    output_push_data.beat.data     = buffer_read_data;
    output_push_data.beat.keep     = landing_meta_q.keep;
    output_push_data.beat.last     = landing_meta_q.last;
    output_push_data.beat.cut      = landing_meta_q.cut;
    output_push_data.beat.fill     = fill_q;
    output_push_data.beat.user     = landing_meta_q.user;
    output_push_data.beat.user.eos = landing_meta_q.last;
    output_push_data.done          = landing_meta_q.done;
  end

  dmsn_fifo #(
      .WIDTH($bits(output_beat_t)),
      .DEPTH(OUTPUT_DEPTH)
  ) u_output_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(landing_q),
      .push_ready(output_push_ready),
      .push_data (output_push_data),
      .pop_valid (output_pop_valid),
      .pop_ready (release_ready),
      .pop_data  (output_head),
      .count     (output_count)
  );

  // Both queues have room by construction, which the checker asserts
  assign push_ready_unused = queue_push_ready ^ output_push_ready;

  assign release_valid = output_pop_valid;
  assign release_beat = output_head.beat;
  assign release_done = output_pop_valid && release_ready && output_head.done;

endmodule
