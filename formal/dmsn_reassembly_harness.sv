// ============================================================================
// dmsn_reassembly_harness.sv : reassembly buffer under the ingress contract
// ============================================================================

module dmsn_reassembly_harness
  import dmsn_pkg::*;
(
    input logic                                   clk,
    input logic                                   port_accept,
    input logic                                   port_last,
    input logic                                   found_holding,
    input logic                                   divert,
    input hold_request_t                          hold,
    input logic             [      BEAT_BITS-1:0] write_data,
    input logic             [BEAT_COUNT_BITS-1:0] write_count,
    input length_t                                write_length,
    input logic                                   write_cut,
    input seq_t                                   write_tcp_end,
    input logic                                   release_choice,
    input release_request_t                       release_request,
    input logic                                   quiet,
    input logic                                   release_ready,
    input logic                                   reassembly_enable,
    input logic             [               31:0] hold_limit
);

  localparam int BYTE_COUNT_BITS = $clog2(LARGEST_PACKET + 1);

  typedef logic [BYTE_COUNT_BITS-1:0] byte_count_t;

  localparam byte_count_t LARGEST_BYTES = byte_count_t'(LARGEST_PACKET);
  localparam byte_count_t FULL_BEAT = byte_count_t'(BEAT_BYTES);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // ==========================================================================
  // Unit
  // ==========================================================================

  config_t            regs_config;
  logic               hold_valid;
  logic               write_valid;
  held_beat_t         write;
  logic               release_valid;
  logic               room_new;
  logic               room_append;
  logic               release_pending;
  logic               offer_valid;
  release_beat_t      offer_beat;
  reassembly_status_t status;
  logic               holding_s2;
  logic               lookup_found;
  hole_t              lookup_entry;
  hole_view_t         lookup_hole;

  always_comb begin
    regs_config                   = '0;
    regs_config.reassembly_enable = reassembly_enable;
    regs_config.hold_limit        = hold_limit;
  end

  dmsn_reassembly u_reassembly (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .regs_config                       (regs_config),
      .ingress_reassembly_lookup_valid   (1'b0),
      .ingress_reassembly_lookup_flow    ('0),
      .reassembly_ingress_holding_s2     (holding_s2),
      .reassembly_ingress_found          (lookup_found),
      .reassembly_ingress_entry          (lookup_entry),
      .reassembly_ingress_hole           (lookup_hole),
      .reassembly_ingress_room_new       (room_new),
      .reassembly_ingress_room_append    (room_append),
      .ingress_reassembly_hold_valid     (hold_valid),
      .ingress_reassembly_hold           (hold),
      .ingress_reassembly_write_valid    (write_valid),
      .ingress_reassembly_write          (write),
      .ingress_reassembly_release_valid  (release_valid),
      .ingress_reassembly_release        (release_request),
      .ingress_reassembly_quiet          (quiet),
      .reassembly_ingress_release_pending(release_pending),
      .reassembly_ingress_release_valid  (offer_valid),
      .reassembly_ingress_release_beat   (offer_beat),
      .ingress_reassembly_release_ready  (release_ready),
      .reassembly_regs_status            (status)
  );

  dmsn_reassembly_formal u_formal (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .hold_valid              (hold_valid),
      .hold                    (hold),
      .hold_create             (u_reassembly.hold_create),
      .free_entry              (u_reassembly.free_entry),
      .line_take               (u_reassembly.opens_line),
      .line_take_index         (u_reassembly.free_line),
      .line_available          (u_reassembly.line_available),
      .line_give               (u_reassembly.line_give),
      .line_give_index         (u_reassembly.line_give_index),
      .descriptor_take_index   (u_reassembly.descriptor_index),
      .descriptor_available    (u_reassembly.descriptor_available),
      .descriptor_give         (u_reassembly.descriptor_give),
      .descriptor_give_index   (u_reassembly.descriptor_give_index),
      .lines_free              (u_reassembly.lines_free_q),
      .lines_reserved          (u_reassembly.lines_reserved_q),
      .lines_in_use            (u_reassembly.lines_in_use_q),
      .descriptors_in_use      (u_reassembly.descriptors_in_use_q),
      .line_fresh              (u_reassembly.u_free_lines.fresh_q),
      .line_stored             (u_reassembly.u_free_lines.stored_q),
      .line_read_pointer       (u_reassembly.u_free_lines.read_pointer_q),
      .line_landing            (u_reassembly.u_free_lines.landing_q),
      .line_landing_index      (u_reassembly.u_free_lines.read_data),
      .line_head_valid         (u_reassembly.u_free_lines.head_valid_q),
      .line_head               (u_reassembly.u_free_lines.head_q),
      .line_list               (u_reassembly.u_free_lines.u_ram.g_flops.memory),
      .descriptor_fresh        (u_reassembly.u_free_descriptors.fresh_q),
      .descriptor_stored       (u_reassembly.u_free_descriptors.stored_q),
      .descriptor_read_pointer (u_reassembly.u_free_descriptors.read_pointer_q),
      .descriptor_landing      (u_reassembly.u_free_descriptors.landing_q),
      .descriptor_landing_index(u_reassembly.u_free_descriptors.read_data),
      .descriptor_head_valid   (u_reassembly.u_free_descriptors.head_valid_q),
      .descriptor_head         (u_reassembly.u_free_descriptors.head_q),
      .descriptor_list         (u_reassembly.u_free_descriptors.u_ram.g_flops.memory),
      .entry_valid             (u_reassembly.entry_valid_q),
      .entry_releasing         (u_reassembly.entry_releasing_q),
      .reader_busy             (u_reassembly.reader_busy_q),
      .reader_entry            (u_reassembly.reader_entry_q),
      .reader_done             (u_reassembly.reader_done),
      .release_valid           (offer_valid),
      .release_ready           (release_ready),
      .release_beat            (offer_beat)
  );

  // ==========================================================================
  // Ingress pipeline model
  // ==========================================================================

  // Port beats move from S0 to S4 one stage a cycle. Released beats take the
  // same stages but never reach the buffer, so only their withhold is kept.
  logic       release_accept;
  logic       accept_last;
  logic       port_in_packet_q;
  logic       released_in_packet_q;
  logic [1:0] withhold_q;
  logic       decision_wait_q;
  logic [4:1] valid_q;
  logic [4:1] first_q;
  logic [4:1] last_q;
  logic [4:3] found_q;
  logic       divert_s4_q;
  logic       divert_q;
  logic       found_segment_q;
  logic       divert_s3;
  logic       found_s3;

  assign release_accept = offer_valid && release_ready;
  assign accept_last = (port_accept && port_last) || (release_accept && offer_beat.last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_in_packet_q     <= 1'b0;
      released_in_packet_q <= 1'b0;
      withhold_q           <= '0;
      decision_wait_q      <= 1'b0;
      valid_q              <= '0;
      first_q              <= '0;
      last_q               <= '0;
      found_q              <= '0;
      divert_s4_q          <= 1'b0;
      divert_q             <= 1'b0;
      found_segment_q      <= 1'b0;
    end else begin
      if (port_accept) begin
        port_in_packet_q <= !port_last;
      end
      if (release_accept) begin
        released_in_packet_q <= !offer_beat.last;
      end
      withhold_q <= accept_last ? 2'd2 : (withhold_q == '0) ? '0 : withhold_q - 1'b1;

      if (valid_q[2] && first_q[2] && found_holding) begin
        decision_wait_q <= 1'b1;
      end else if (valid_q[4] && last_q[4]) begin
        decision_wait_q <= 1'b0;
      end

      valid_q <= {valid_q[3:1], port_accept};
      first_q <= {first_q[3:1], !port_in_packet_q};
      last_q  <= {last_q[3:1], port_last};
      found_q <= {found_s3, valid_q[2] && first_q[2] && found_holding};

      if (valid_q[3]) begin
        divert_q        <= divert_s3;
        found_segment_q <= found_s3;
      end
      divert_s4_q <= divert_s3;
    end
  end

  // Segment flags are chosen at the first beat and kept to the last
  assign divert_s3 = valid_q[3] && (first_q[3] ? divert : divert_q);
  assign found_s3  = first_q[3] ? found_q[3] : found_segment_q;

  // ==========================================================================
  // Ingress contract
  // ==========================================================================

  logic        model_quiet;
  logic        first_allowed;
  logic        hold_allowed;
  logic        release_allowed;
  logic        entry_holding;
  logic        entry_releasing;
  byte_count_t segment_bytes_q;
  byte_count_t beat_bytes;

  // A port first beat waits for a pending or offered release, the decision
  // wait and the withhold. A released beat is taken only at a boundary.
  assign first_allowed = !release_pending && !offer_valid && !decision_wait_q
                       && !released_in_packet_q;
  assign model_quiet = !port_in_packet_q && (valid_q == '0);

  assign entry_holding = u_reassembly.entry_valid_q[hold.entry]
                       && !u_reassembly.entry_releasing_q[hold.entry];
  assign entry_releasing = u_reassembly.entry_valid_q[hold.entry]
                         && u_reassembly.entry_releasing_q[hold.entry];

  always_comb begin
    unique case (hold.op)
      HOLE_HOLD: hold_allowed = hold.found ? (entry_holding && found_s3 && room_append) : room_new;
      HOLE_JOIN: hold_allowed = entry_releasing;
      HOLE_REFUSE_JOIN: hold_allowed = entry_holding && found_s3;
      default: hold_allowed = 1'b0;
    endcase
  end

  assign release_allowed = valid_q[4] && last_q[4] && !divert_s4_q && found_q[4]
                         && u_reassembly.entry_valid_q[release_request.entry]
                         && !u_reassembly.entry_releasing_q[release_request.entry];

  // Bytes are packed, so only the last beat may be partial
  assign beat_bytes = byte_count_t'(write_count);

  always_ff @(posedge clk) begin
    if (write_valid) begin
      segment_bytes_q <= (hold_valid ? '0 : segment_bytes_q) + beat_bytes;
    end
  end

  assign hold_valid = divert_s3 && first_q[3];
  assign write_valid = divert_s3;
  assign release_valid = release_choice && release_allowed;

  always_comb begin
    write         = '0;
    write.last    = last_q[3];
    write.data    = write_data;
    write.count   = write_count;
    write.length  = write_length;
    write.cut     = write_cut;
    write.tcp_end = write_tcp_end;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (!port_accept || ((withhold_q == '0) && !release_accept
                               && (port_in_packet_q || first_allowed)));
      assume (!release_ready || ((withhold_q == '0) && !port_in_packet_q));
      assume (!quiet || model_quiet);
      assume (!hold_valid || hold_allowed);
      assume (write_count <= BEAT_COUNT_BITS'(BEAT_BYTES));
      if (write_valid) begin
        assume (last_q[3] || (beat_bytes == '0) || (beat_bytes == FULL_BEAT));
        assume ((hold_valid ? '0 : segment_bytes_q) + beat_bytes <= LARGEST_BYTES);
        assume (!last_q[3]
                || (write_length == length_t'((hold_valid ? '0 : segment_bytes_q) + beat_bytes)));
        assume (!last_q[3] || (write_length != '0));
      end
    end else begin
      assume (!port_accept && !release_ready);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cover_hold_new : cover (hold_valid && (hold.op == HOLE_HOLD) && !hold.found);
      cover_hold_append : cover (hold_valid && (hold.op == HOLE_HOLD) && hold.found);
      cover_join : cover (hold_valid && (hold.op == HOLE_JOIN));
      cover_refuse_join : cover (hold_valid && (hold.op == HOLE_REFUSE_JOIN));
      cover_second_line : cover (u_reassembly.opens_line && (u_reassembly.current_lines != '0));
      cover_fill_done : cover (u_reassembly.reader_done && offer_beat.fill);
      cover_flush_done : cover (u_reassembly.reader_done && !offer_beat.fill);
      cover_descriptor_reused : cover (hold_valid && !u_reassembly.u_free_descriptors.fresh);
      cover_two_segments_released :
      cover (release_accept && offer_beat.last && !u_reassembly.reader_done
             && (u_formal.sent_count_q[u_reassembly.reader_entry_q] != '0));
    end
  end

endmodule
