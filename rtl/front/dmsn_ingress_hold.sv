// ============================================================================
// dmsn_ingress_hold.sv : stage 3 hold decision for the reassembly buffer
// ============================================================================

module dmsn_ingress_hold
  import dmsn_pkg::*;
  import dmsn_ingress_pkg::*;
(
    input logic clk,

    // Reassembly enable of the cycle that accepted the beat at stage 3
    input logic reassembly_s3,

    // Beat and flow class at stage 3
    input logic        valid_s3,
    input stage_beat_t beat_s3,
    input logic        lookup_s3,
    input logic        zero_s3,
    input logic        ahead_s3,
    input logic        ahead_any_s3,
    input seq_t        tcp_end_s3,

    // Hole entry of the flow
    input logic       reassembly_ingress_found,
    input hole_t      reassembly_ingress_entry,
    input hole_view_t reassembly_ingress_hole,
    input logic       reassembly_ingress_room_new,
    input logic       reassembly_ingress_room_append,

    // Decision
    output logic  divert_s3,
    output logic  hold_new,
    output logic  hold_append,
    output logic  refused,
    output logic  holding_s3,
    output hole_t entry_s3,
    output seq_t  start_s3,

    // Reassembly buffer
    output logic          ingress_reassembly_hold_valid,
    output hold_request_t ingress_reassembly_hold,
    output logic          ingress_reassembly_write_valid,
    output held_beat_t    ingress_reassembly_write
);

  // The flow's entry as the reassembly buffer sees it in this cycle
  logic found;
  logic holding;
  logic contiguous;
  logic joins;
  logic refuse_join;
  logic off_join;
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
  assign off_join = holding && !reassembly_s3 && !zero_s3;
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

  // Fields that only the scan path reads
  wire beat_unused;
  assign beat_unused = ^{beat_s3.released, beat_s3.offset, beat_s3.opens_line, beat_s3.lines_used,
                         beat_s3.map, beat_s3.beat_index, beat_s3.generation,
                         beat_s3.first_match_mode, beat_s3.police};

endmodule
