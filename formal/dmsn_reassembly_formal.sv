// ============================================================================
// dmsn_reassembly_formal.sv : ownership, order and reserve of held segments
// ============================================================================

module dmsn_reassembly_formal
  import dmsn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          hold_valid,
    input hold_request_t hold,
    input logic          hold_create,
    input hole_t         free_entry,

    input logic                                 line_take,
    input held_line_t                           line_take_index,
    input logic                                 line_available,
    input logic                                 line_give,
    input held_line_t                           line_give_index,
    input held_descriptor_t                     descriptor_take_index,
    input logic                                 descriptor_available,
    input logic                                 descriptor_give,
    input held_descriptor_t                     descriptor_give_index,
    input logic             [ HELD_LINE_BITS:0] lines_free,
    input logic             [ HELD_LINE_BITS:0] lines_reserved,
    input logic             [ HELD_LINE_BITS:0] lines_in_use,
    input logic             [DESCRIPTOR_BITS:0] descriptors_in_use,

    input logic       [HELD_LINE_BITS:0] line_fresh,
    input logic       [HELD_LINE_BITS:0] line_stored,
    input held_line_t                    line_read_pointer,
    input logic                          line_landing,
    input held_line_t                    line_landing_index,
    input logic                          line_head_valid,
    input held_line_t                    line_head,
    input held_line_t                    line_list         [HELD_LINES],

    input logic             [DESCRIPTOR_BITS:0] descriptor_fresh,
    input logic             [DESCRIPTOR_BITS:0] descriptor_stored,
    input held_descriptor_t                     descriptor_read_pointer,
    input logic                                 descriptor_landing,
    input held_descriptor_t                     descriptor_landing_index,
    input logic                                 descriptor_head_valid,
    input held_descriptor_t                     descriptor_head,
    input held_descriptor_t                     descriptor_list         [HELD_DESCRIPTORS],

    input logic  [HOLE_ENTRIES-1:0] entry_valid,
    input logic  [HOLE_ENTRIES-1:0] entry_releasing,
    input logic                     reader_busy,
    input hole_t                    reader_entry,
    input logic                     reader_done,

    input logic          release_valid,
    input logic          release_ready,
    input release_beat_t release_beat
);

  localparam int ORDER_BITS = DESCRIPTOR_BITS + 1;

  typedef logic [HELD_LINE_BITS:0] line_count_t;
  typedef logic [DESCRIPTOR_BITS:0] descriptor_count_t;
  typedef logic [ORDER_BITS-1:0] order_t;

  localparam line_count_t ALL_LINES = line_count_t'(HELD_LINES);
  localparam line_count_t LARGEST_LINE_COUNT = line_count_t'(LARGEST_LINES);
  localparam descriptor_count_t ALL_DESCRIPTORS = descriptor_count_t'(HELD_DESCRIPTORS);

  logic release_accept;
  logic joining;

  assign release_accept = release_valid && release_ready;
  assign joining = hold_valid && (hold.op != HOLE_HOLD);

  // ==========================================================================
  // Ownership
  // ==========================================================================

  logic [HELD_LINES-1:0] line_owned_q;
  logic [HELD_DESCRIPTORS-1:0] descriptor_owned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_owned_q       <= '0;
      descriptor_owned_q <= '0;
    end else begin
      if (line_give) begin
        line_owned_q[line_give_index] <= 1'b0;
      end
      if (line_take) begin
        line_owned_q[line_take_index] <= 1'b1;
      end
      if (descriptor_give) begin
        descriptor_owned_q[descriptor_give_index] <= 1'b0;
      end
      if (hold_valid) begin
        descriptor_owned_q[descriptor_take_index] <= 1'b1;
      end
    end
  end

  logic line_take_ok;
  logic line_give_ok;
  logic descriptor_take_ok;
  logic descriptor_give_ok;
  logic line_count_ok;
  logic descriptor_count_ok;
  logic line_exclusive_ok;
  logic descriptor_exclusive_ok;

  assign line_take_ok = !line_take || (line_available && !line_owned_q[line_take_index]);
  assign line_give_ok = !line_give || line_owned_q[line_give_index];
  assign descriptor_take_ok = !hold_valid
                            || (descriptor_available && !descriptor_owned_q[descriptor_take_index]);
  assign descriptor_give_ok = !descriptor_give || descriptor_owned_q[descriptor_give_index];

  // The free lists hold exactly what is not owned, and the admission counts
  // charge exactly what is owned
  assign line_count_ok = (ALL_LINES - line_fresh + line_stored
                          + line_count_t'(line_landing || line_head_valid)
                          == ALL_LINES - line_count_t'($countones(
      line_owned_q
  ))) && (lines_in_use == line_count_t'($countones(
      line_owned_q
  ))) && (lines_free + lines_reserved + lines_in_use == ALL_LINES);
  assign descriptor_count_ok = (ALL_DESCRIPTORS - descriptor_fresh + descriptor_stored
                                + descriptor_count_t'(descriptor_landing || descriptor_head_valid)
                                == ALL_DESCRIPTORS
                                   - descriptor_count_t'($countones(
      descriptor_owned_q
  ))) && (descriptors_in_use == descriptor_count_t'($countones(
      descriptor_owned_q
  )));

  // No member of a free list is owned
  always_comb begin
    held_line_t       line;
    held_descriptor_t descriptor;
    line_exclusive_ok = 1'b1;
    for (int index = 0; index < HELD_LINES; index++) begin
      if ((line_count_t'(index) >= line_fresh) && line_owned_q[index]) begin
        line_exclusive_ok = 1'b0;
      end
      line = line_list[held_line_t'(line_read_pointer+held_line_t'(index))];
      if ((line_count_t'(index) < line_stored) && line_owned_q[line]) begin
        line_exclusive_ok = 1'b0;
      end
    end
    line = line_landing ? line_landing_index : line_head;
    if ((line_landing || line_head_valid) && line_owned_q[line]) begin
      line_exclusive_ok = 1'b0;
    end

    descriptor_exclusive_ok = 1'b1;
    for (int index = 0; index < HELD_DESCRIPTORS; index++) begin
      if ((descriptor_count_t'(index) >= descriptor_fresh) && descriptor_owned_q[index]) begin
        descriptor_exclusive_ok = 1'b0;
      end
      descriptor = descriptor_list[held_descriptor_t'(descriptor_read_pointer
                                                      + held_descriptor_t'(index))];
      if ((descriptor_count_t'(index) < descriptor_stored) && descriptor_owned_q[descriptor]) begin
        descriptor_exclusive_ok = 1'b0;
      end
    end
    descriptor = descriptor_landing ? descriptor_landing_index : descriptor_head;
    if ((descriptor_landing || descriptor_head_valid) && descriptor_owned_q[descriptor]) begin
      descriptor_exclusive_ok = 1'b0;
    end
  end

  // ==========================================================================
  // Order
  // ==========================================================================

  // Each descriptor records its entry, its place in the entry's list and the
  // sideband it was held with. A descriptor is returned before its last beat
  // leaves, and no hold is taken while the reader is busy, so its record
  // stays intact until its segment has left.
  hole_t                            descriptor_entry_q[HELD_DESCRIPTORS];
  order_t                           descriptor_order_q[HELD_DESCRIPTORS];
  tuser_in_t                        descriptor_user_q [HELD_DESCRIPTORS];
  logic      [HELD_DESCRIPTORS-1:0] descriptor_live_q;
  order_t                           held_count_q      [    HOLE_ENTRIES];
  order_t                           sent_count_q      [    HOLE_ENTRIES];
  logic                             in_segment_q;
  logic                             segment_start;
  hole_t                            hold_entry;
  order_t                           sent_count;
  order_t                           held_count;

  assign segment_start = release_accept && !in_segment_q;
  assign hold_entry = hold_create ? free_entry : hold.entry;
  assign sent_count = sent_count_q[reader_entry];
  assign held_count = held_count_q[reader_entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_segment_q      <= 1'b0;
      descriptor_live_q <= '0;
      for (int entry = 0; entry < HOLE_ENTRIES; entry++) begin
        held_count_q[entry] <= '0;
        sent_count_q[entry] <= '0;
      end
    end else begin
      if (release_accept) begin
        in_segment_q <= !release_beat.last;
      end
      if (segment_start) begin
        sent_count_q[reader_entry] <= sent_count + 1'b1;
      end
      if (hold_create) begin
        held_count_q[free_entry] <= order_t'(1);
        sent_count_q[free_entry] <= '0;
        for (int descriptor = 0; descriptor < HELD_DESCRIPTORS; descriptor++) begin
          if (descriptor_entry_q[descriptor] == free_entry) begin
            descriptor_live_q[descriptor] <= 1'b0;
          end
        end
      end else if (hold_valid) begin
        held_count_q[hold.entry] <= held_count_q[hold.entry] + 1'b1;
      end
      if (hold_valid) begin
        descriptor_live_q[descriptor_take_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hold_valid) begin
      descriptor_entry_q[descriptor_take_index] <= hold_entry;
      descriptor_order_q[descriptor_take_index] <= hold_create ? '0 : held_count_q[hold.entry];
      descriptor_user_q[descriptor_take_index]  <= hold.user;
    end
  end

  logic order_ok;
  logic release_once_ok;
  logic expected_found;

  always_comb begin
    expected_found = 1'b0;
    for (int descriptor = 0; descriptor < HELD_DESCRIPTORS; descriptor++) begin
      if (descriptor_live_q[descriptor] && (descriptor_entry_q[descriptor] == reader_entry)
          && (descriptor_order_q[descriptor] == sent_count)
          && (descriptor_user_q[descriptor].group_mask == release_beat.user.group_mask)
          && (descriptor_user_q[descriptor].stream == release_beat.user.stream)
          && (descriptor_user_q[descriptor].seq == release_beat.user.seq)
          && (descriptor_user_q[descriptor].flow == release_beat.user.flow)) begin
        expected_found = 1'b1;
      end
    end
  end

  // The next segment of the entry leaves, and the last leaves with the list
  assign order_ok = !segment_start || (reader_busy && (sent_count < held_count) && expected_found);
  assign release_once_ok = !reader_done || (sent_count + order_t'(segment_start) == held_count);

  // ==========================================================================
  // Reserve
  // ==========================================================================

  logic release_owner_ok;
  logic join_room_ok;

  assign release_owner_ok = !release_valid
                          || (reader_busy && entry_valid[reader_entry]
                              && entry_releasing[reader_entry]);
  assign join_room_ok = !joining
                      || ((lines_free >= LARGEST_LINE_COUNT)
                          && (descriptors_in_use < ALL_DESCRIPTORS));

  // ==========================================================================
  // Assertions, formal
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      reassembly_line_take : assert (line_take_ok);
      reassembly_line_give : assert (line_give_ok);
      reassembly_descriptor_take : assert (descriptor_take_ok);
      reassembly_descriptor_give : assert (descriptor_give_ok);
      reassembly_line_count : assert (line_count_ok);
      reassembly_descriptor_count : assert (descriptor_count_ok);
      reassembly_line_exclusive : assert (line_exclusive_ok);
      reassembly_descriptor_exclusive : assert (descriptor_exclusive_ok);
      reassembly_segment_order : assert (order_ok);
      reassembly_release_once : assert (release_once_ok);
      reassembly_release_owner : assert (release_owner_ok);
      reassembly_join_room : assert (join_room_ok);
    end
  end

endmodule
