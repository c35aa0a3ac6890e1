// ============================================================================
// dmsn_reassembly_checker.sv : reassembly buffer assertions
// ============================================================================

module dmsn_reassembly_checker
  import dmsn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic reassembly_enable,

    // Ports
    input logic               hold_valid,
    input hold_request_t      hold,
    input logic               write_valid,
    input logic               write_last,
    input logic               release_request_valid,
    input release_request_t   release_request,
    input logic               quiet,
    input logic               room_new,
    input logic               room_append,
    input logic               release_pending,
    input logic               release_valid,
    input release_beat_t      release_beat,
    input logic               release_ready,
    input reassembly_status_t status,

    // Hole table
    input logic  [HOLE_ENTRIES-1:0] entry_valid_q,
    input logic  [HOLE_ENTRIES-1:0] entry_releasing_q,
    input logic  [HOLE_ENTRIES-1:0] entry_flush_q,
    input logic                     hold_create,
    input hole_t                    free_entry,
    input logic                     expired_q,
    input hole_t                    expired_entry_q,

    // Writes and storage
    input logic                                           segment_open_q,
    input logic                                           write_pending,
    input logic             [$clog2(LARGEST_LINES+1)-1:0] lines_total,
    input logic                                           line_take,
    input held_line_t                                     line_take_index,
    input logic                                           line_available,
    input logic                                           line_give,
    input held_line_t                                     line_give_index,
    input held_descriptor_t                               descriptor_take_index,
    input logic                                           descriptor_available,
    input logic                                           descriptor_give,
    input held_descriptor_t                               descriptor_give_index,
    input logic             [           HELD_LINE_BITS:0] lines_free_q,
    input logic             [           HELD_LINE_BITS:0] lines_reserved_q,
    input logic             [           HELD_LINE_BITS:0] lines_in_use_q,
    input logic             [          DESCRIPTOR_BITS:0] descriptors_in_use_q,
    input logic             [                HOLE_BITS:0] entries_in_use_q,

    // Reader
    input logic  pick,
    input logic  reader_busy_q,
    input hole_t reader_entry_q,
    input logic  reader_done
);

  typedef logic [HELD_LINE_BITS:0] line_count_t;
  typedef logic [DESCRIPTOR_BITS:0] descriptor_count_t;
  typedef logic [HOLE_BITS:0] entry_count_t;
  typedef logic [FLOW_BITS-1:0] flow_t;
  typedef logic [$clog2(LARGEST_LINES+1)-1:0] segment_lines_t;

  localparam line_count_t ALL_LINES = line_count_t'(HELD_LINES);
  localparam line_count_t LARGEST_LINE_COUNT = line_count_t'(LARGEST_LINES);
  localparam line_count_t ADMIT_LINES = line_count_t'(HOLD_ADMIT_LINES);
  localparam descriptor_count_t ALL_DESCRIPTORS = descriptor_count_t'(HELD_DESCRIPTORS);
  localparam descriptor_count_t ADMIT_DESCRIPTORS_IN_USE =
      descriptor_count_t'(HELD_DESCRIPTORS - HOLD_ADMIT_DESCRIPTORS);
  localparam entry_count_t ALL_ENTRIES = entry_count_t'(HOLE_ENTRIES);
  localparam segment_lines_t SEGMENT_LINES = segment_lines_t'(LARGEST_LINES);

  logic release_accept;
  logic hold_op;
  logic join_op;
  logic refuse_join_op;

  assign release_accept = release_valid && release_ready;
  assign hold_op = hold_valid && (hold.op == HOLE_HOLD);
  assign join_op = hold_valid && (hold.op == HOLE_JOIN);
  assign refuse_join_op = hold_valid && (hold.op == HOLE_REFUSE_JOIN);

  // ==========================================================================
  // Requests from ingress
  // ==========================================================================

  hold_op_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_valid |-> (hold_op || join_op || refuse_join_op));

  new_hold_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) hold_op && !hold.found |-> room_new);

  append_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) hold_op && hold.found |-> room_append);

  append_to_holding_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    (hold_op && hold.found) || refuse_join_op
    |-> entry_valid_q[hold.entry] && !entry_releasing_q[hold.entry]);

  join_to_releasing_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    join_op |-> entry_valid_q[hold.entry] && entry_releasing_q[hold.entry]);

  // Rule 5: a join or refuse-join always finds its reservation
  join_finds_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    join_op || refuse_join_op
    |-> (lines_free_q >= LARGEST_LINE_COUNT) && (descriptors_in_use_q < ALL_DESCRIPTORS));

  hold_with_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> write_valid);

  hold_between_segments :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> !segment_open_q);

  write_in_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && !hold_valid |-> segment_open_q);

  release_request_to_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_request_valid |-> entry_valid_q[release_request.entry]);

  // ==========================================================================
  // Hole table
  // ==========================================================================

  flow_t entry_flow_q[HOLE_ENTRIES];
  logic  flow_taken;

  always_ff @(posedge clk) begin
    if (hold_create) begin
      entry_flow_q[free_entry] <= hold.user.flow[FLOW_BITS-1:0];
    end
  end

  always_comb begin
    flow_taken = 1'b0;
    for (int index = 0; index < HOLE_ENTRIES; index++) begin
      if (entry_valid_q[index] && (entry_flow_q[index] == hold.user.flow[FLOW_BITS-1:0])) begin
        flow_taken = 1'b1;
      end
    end
  end

  one_entry_per_flow :
  assert property (@(posedge clk) disable iff (!rst_n) hold_create |-> !flow_taken);

  entry_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    entries_in_use_q == entry_count_t'($countones(
      entry_valid_q
  )));

  releasing_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_releasing_q & ~entry_valid_q) == '0);

  pending_while_releasing :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_pending == ((entry_releasing_q & entry_valid_q) != '0 || reader_busy_q));

  // Level-sensitive flush-all: only an entry made in that cycle still holds
  disabled_flushes_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    !reassembly_enable && !hold_create |=> (entry_valid_q & ~entry_releasing_q) == '0);

  // Holds of segments classed before the turn-off arrive up to three cycles
  // after it, and are flushed as well
  logic [2:0] off_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_history_q <= '0;
    end else begin
      off_history_q <= {off_history_q[1:0], !reassembly_enable};
    end
  end

  late_holds_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (off_history_q != '0) && !hold_create |=> (entry_valid_q & ~entry_releasing_q) == '0);

  // ==========================================================================
  // Line and descriptor accounting
  // ==========================================================================

  logic [      HELD_LINES-1:0] line_allocated_q;
  logic [HELD_DESCRIPTORS-1:0] descriptor_allocated_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_allocated_q       <= '0;
      descriptor_allocated_q <= '0;
    end else begin
      if (line_give) begin
        line_allocated_q[line_give_index] <= 1'b0;
      end
      if (line_take) begin
        line_allocated_q[line_take_index] <= 1'b1;
      end
      if (descriptor_give) begin
        descriptor_allocated_q[descriptor_give_index] <= 1'b0;
      end
      if (hold_valid) begin
        descriptor_allocated_q[descriptor_take_index] <= 1'b1;
      end
    end
  end

  lines_add_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    lines_free_q + lines_reserved_q + lines_in_use_q == ALL_LINES);

  lines_free_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) lines_free_q <= ALL_LINES);

  descriptors_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) descriptors_in_use_q <= ALL_DESCRIPTORS);

  line_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_take |-> line_available && !line_allocated_q[line_take_index]);

  line_given_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_give |-> line_allocated_q[line_give_index]);

  descriptor_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_valid |-> descriptor_available && !descriptor_allocated_q[descriptor_take_index]);

  descriptor_given_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    descriptor_give |-> descriptor_allocated_q[descriptor_give_index]);

  // What the free lists have handed out and not taken back is in use. The
  // free list checker holds what each list can still hand out against the
  // same sums.
  line_count_t       lines_handed_q;
  descriptor_count_t descriptors_handed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_handed_q       <= '0;
      descriptors_handed_q <= '0;
    end else begin
      lines_handed_q <= lines_handed_q + line_count_t'(line_take) - line_count_t'(line_give);
      descriptors_handed_q <= descriptors_handed_q + descriptor_count_t'(hold_valid)
                            - descriptor_count_t'(descriptor_give);
    end
  end

  line_list_complete :
  assert property (@(posedge clk) disable iff (!rst_n) lines_handed_q == lines_in_use_q);

  descriptor_list_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    descriptors_handed_q == descriptors_in_use_q);

  segment_within_reservation :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid |-> lines_total <= SEGMENT_LINES);

  nothing_left_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    (entries_in_use_q == '0) && !segment_open_q
    |-> (lines_in_use_q == '0) && (lines_reserved_q == '0) && (descriptors_in_use_q == '0));

  status_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    status.lines == lines_in_use_q && status.descriptors == descriptors_in_use_q
    && status.entries == entries_in_use_q);

  // ==========================================================================
  // Selected counts and room
  // ==========================================================================

  line_count_t       reserve_step;
  line_count_t       return_step;
  logic              sums_valid_q;
  line_count_t       lines_free_sum_q;
  line_count_t       lines_reserved_sum_q;
  line_count_t       lines_in_use_sum_q;
  descriptor_count_t descriptors_in_use_sum_q;

  // Plain sums of the steps, against which the selected counts are checked
  assign reserve_step = hold_valid ? LARGEST_LINE_COUNT : '0;
  assign return_step = (write_valid && write_last) ? LARGEST_LINE_COUNT - line_count_t'(lines_total)
                                                   : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums_valid_q <= 1'b0;
    end else begin
      sums_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    lines_free_sum_q <= lines_free_q - reserve_step + return_step + line_count_t'(line_give);
    lines_reserved_sum_q <= lines_reserved_q + reserve_step - return_step
                          - line_count_t'(line_take);
    lines_in_use_sum_q <= lines_in_use_q + line_count_t'(line_take) - line_count_t'(line_give);
    descriptors_in_use_sum_q <= descriptors_in_use_q + descriptor_count_t'(hold_valid)
                              - descriptor_count_t'(descriptor_give);
  end

  counts_match_sums :
  assert property (@(posedge clk) disable iff (!rst_n)
    sums_valid_q |-> (lines_free_q == lines_free_sum_q) && (lines_reserved_q == lines_reserved_sum_q)
    && (lines_in_use_q == lines_in_use_sum_q)
    && (descriptors_in_use_q == descriptors_in_use_sum_q));

  room_matches_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    room_append == ((lines_free_q >= ADMIT_LINES)
                    && (descriptors_in_use_q <= ADMIT_DESCRIPTORS_IN_USE))
    && room_new == (room_append && !(&entry_valid_q)));

  // ==========================================================================
  // Release reader
  // ==========================================================================

  dmsn_handshake_checker #(
      .WIDTH($bits(release_beat_t))
  ) u_release_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (release_valid),
      .ready  (release_ready),
      .payload(release_beat)
  );

  pick_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> quiet && !write_pending);

  beat_from_releasing_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid
    |-> reader_busy_q && entry_valid_q[reader_entry_q] && entry_releasing_q[reader_entry_q]);

  no_append_while_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_valid && reader_busy_q |-> hold.entry != reader_entry_q || (hold_op && !hold.found));

  fill_matches_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> release_beat.fill == !entry_flush_q[reader_entry_q]);

  eos_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> release_beat.user.eos == release_beat.last);

  cut_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid && release_beat.cut |-> release_beat.last);

  full_before_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid && !release_beat.last |-> (&release_beat.keep));

  no_bubble_in_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_accept && !release_beat.last |=> release_valid);

  next_segment_in_withhold :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_accept && release_beat.last && !reader_done |-> ##[1:2] release_valid);

  // ==========================================================================
  // Segment order within an entry
  // ==========================================================================

  localparam int ORDER_BITS = DESCRIPTOR_BITS + 1;

  typedef logic [ORDER_BITS-1:0] order_t;
  typedef logic [TUSER_IN_BITS-2:0] fields_t;

  fields_t held_fields_q[HOLE_ENTRIES][HELD_DESCRIPTORS];
  order_t  held_count_q [HOLE_ENTRIES];
  order_t  sent_count_q [HOLE_ENTRIES];
  logic    in_segment_q;
  logic    segment_start;
  fields_t expected_fields;
  order_t  sent_count;
  order_t  held_count;
  fields_t released_fields;

  assign segment_start = release_accept && !in_segment_q;
  assign sent_count = sent_count_q[reader_entry_q];
  assign held_count = held_count_q[reader_entry_q];
  assign expected_fields = held_fields_q[reader_entry_q][sent_count[DESCRIPTOR_BITS-1:0]];
  assign released_fields = release_beat.user[TUSER_IN_BITS-2:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_segment_q <= 1'b0;
    end else if (release_accept) begin
      in_segment_q <= !release_beat.last;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_valid) begin
      if (hold_create) begin
        held_fields_q[free_entry][0] <= hold.user[TUSER_IN_BITS-2:0];
        held_count_q[free_entry]     <= order_t'(1);
        sent_count_q[free_entry]     <= '0;
      end else begin
        held_fields_q[hold.entry][held_count_q[hold.entry][DESCRIPTOR_BITS-1:0]] <=
            hold.user[TUSER_IN_BITS-2:0];
        held_count_q[hold.entry] <= held_count_q[hold.entry] + 1'b1;
      end
    end
    if (segment_start) begin
      sent_count_q[reader_entry_q] <= sent_count + 1'b1;
    end
  end

  segments_in_held_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    segment_start |-> (sent_count < held_count) && (released_fields == expected_fields));

  every_segment_released :
  assert property (@(posedge clk) disable iff (!rst_n)
    reader_done |-> sent_count + order_t'(segment_start) == held_count);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  logic [BEAT_INDEX_BITS-1:0] segment_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_beat_q <= '0;
    end else if (release_accept) begin
      segment_beat_q <= release_beat.last ? '0 : segment_beat_q + 1'b1;
    end
  end

  cover_reassembly_hold :
  cover property (@(posedge clk) disable iff (!rst_n) hold_op && !hold.found);

  cover_reassembly_append :
  cover property (@(posedge clk) disable iff (!rst_n) hold_op && hold.found);

  cover_reassembly_join :
  cover property (@(posedge clk) disable iff (!rst_n) join_op);

  cover_reassembly_refuse_join :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_join_op);

  cover_reassembly_fill_release :
  cover property (@(posedge clk) disable iff (!rst_n) reader_done && release_beat.fill);

  cover_reassembly_flush_release :
  cover property (@(posedge clk) disable iff (!rst_n) reader_done && !release_beat.fill);

  cover_reassembly_timeout_flush :
  cover property (@(posedge clk) disable iff (!rst_n)
    expired_q && entry_valid_q[expired_entry_q] && !entry_releasing_q[expired_entry_q]);

  cover_reassembly_flush_all :
  cover property (@(posedge clk) disable iff (!rst_n)
    !reassembly_enable && ((entry_valid_q & ~entry_releasing_q) != '0));

  cover_reassembly_line_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
    release_accept && !release_beat.last && (segment_beat_q == '1) ##1 release_accept);

  cover_reassembly_segment_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
    release_accept && release_beat.last && !reader_done ##1 release_valid);

  cover_reassembly_admission_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
    (lines_free_q < ADMIT_LINES) && (lines_free_q >= LARGEST_LINE_COUNT));

  cover_reassembly_join_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
    (join_op || refuse_join_op) && (lines_free_q < ADMIT_LINES));

  cover_reassembly_descriptors_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n)
    descriptors_in_use_q > ADMIT_DESCRIPTORS_IN_USE);

  cover_reassembly_entries_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) entries_in_use_q == ALL_ENTRIES);

endmodule

bind dmsn_reassembly dmsn_reassembly_checker u_reassembly_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .reassembly_enable    (regs_config.reassembly_enable),
    .hold_valid           (ingress_reassembly_hold_valid),
    .hold                 (ingress_reassembly_hold),
    .write_valid          (ingress_reassembly_write_valid),
    .write_last           (ingress_reassembly_write.last),
    .release_request_valid(ingress_reassembly_release_valid),
    .release_request      (ingress_reassembly_release),
    .quiet                (ingress_reassembly_quiet),
    .room_new             (reassembly_ingress_room_new),
    .room_append          (reassembly_ingress_room_append),
    .release_pending      (reassembly_ingress_release_pending),
    .release_valid        (reassembly_ingress_release_valid),
    .release_beat         (reassembly_ingress_release_beat),
    .release_ready        (ingress_reassembly_release_ready),
    .status               (reassembly_regs_status),
    .entry_valid_q        (entry_valid_q),
    .entry_releasing_q    (entry_releasing_q),
    .entry_flush_q        (entry_flush_q),
    .hold_create          (hold_create),
    .free_entry           (free_entry),
    .expired_q            (expired_q),
    .expired_entry_q      (expired_entry_q),
    .segment_open_q       (segment_open_q),
    .write_pending        (write_pending),
    .lines_total          (lines_total),
    .line_take            (opens_line),
    .line_take_index      (free_line),
    .line_available       (line_available),
    .line_give            (line_give),
    .line_give_index      (line_give_index),
    .descriptor_take_index(descriptor_index),
    .descriptor_available (descriptor_available),
    .descriptor_give      (descriptor_give),
    .descriptor_give_index(descriptor_give_index),
    .lines_free_q         (lines_free_q),
    .lines_reserved_q     (lines_reserved_q),
    .lines_in_use_q       (lines_in_use_q),
    .descriptors_in_use_q (descriptors_in_use_q),
    .entries_in_use_q     (entries_in_use_q),
    .pick                 (pick),
    .reader_busy_q        (reader_busy_q),
    .reader_entry_q       (reader_entry_q),
    .reader_done          (reader_done)
);
