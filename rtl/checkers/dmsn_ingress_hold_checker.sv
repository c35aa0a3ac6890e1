// ============================================================================
// dmsn_ingress_hold_checker.sv : hold decision and arrival order assertions
// ============================================================================

module dmsn_ingress_hold_checker
  import dmsn_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          reassembly_s3,
    input logic          valid_s3,
    input logic          first_s3,
    input logic          released_s3,
    input seq_t          seq_s3,
    input logic          divert_s3,
    input logic          refused,
    input logic          lookup_s3,
    input logic          zero_s3,
    input logic          ahead_s3,
    input logic          reassembly_ingress_found,
    input hole_view_t    reassembly_ingress_hole,
    input logic          reassembly_ingress_room_new,
    input logic          reassembly_ingress_room_append,
    input logic          ingress_reassembly_hold_valid,
    input hold_request_t ingress_reassembly_hold,
    input logic          ingress_reassembly_write_valid
);

  // ==========================================================================
  // Arrival order within a flow
  // ==========================================================================

  logic found;

  assign found = lookup_s3 && reassembly_ingress_found;

  releasing_flow_joins :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s3 && found && reassembly_ingress_hole.releasing && !zero_s3
    |-> divert_s3 && ingress_reassembly_hold_valid
        && (ingress_reassembly_hold.op == HOLE_JOIN));

  zero_bytes_never_diverted :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 && zero_s3 |-> !divert_s3);

  released_never_diverted :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s3 && released_s3 |-> !divert_s3 && !ingress_reassembly_hold_valid
                                && !ingress_reassembly_write_valid);

  hold_only_at_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_reassembly_hold_valid |-> valid_s3 && first_s3 && lookup_s3);

  // A segment is held or refused only when classed with reassembly on
  hold_only_when_classed :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_reassembly_hold_valid && (ingress_reassembly_hold.op == HOLE_HOLD) |-> reassembly_s3);

  refused_only_when_classed :
  assert property (@(posedge clk) disable iff (!rst_n) refused |-> reassembly_s3);

  writes_only_diverted :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_reassembly_write_valid == (valid_s3 && divert_s3));

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // Decision rows
  logic holding;
  logic contiguous;

  assign holding = found && !reassembly_ingress_hole.releasing;
  assign contiguous = (seq_s3 == reassembly_ingress_hole.tcp_end);

  cover_ingress_hold_new :
  cover property (@(posedge clk) disable iff (!rst_n)
    ingress_reassembly_hold_valid && (ingress_reassembly_hold.op == HOLE_HOLD)
    && !ingress_reassembly_hold.found);

  cover_ingress_hold_append :
  cover property (@(posedge clk) disable iff (!rst_n)
    ingress_reassembly_hold_valid && (ingress_reassembly_hold.op == HOLE_HOLD)
    && ingress_reassembly_hold.found);

  cover_ingress_join :
  cover property (@(posedge clk) disable iff (!rst_n)
    ingress_reassembly_hold_valid && (ingress_reassembly_hold.op == HOLE_JOIN));

  cover_ingress_refuse_join :
  cover property (@(posedge clk) disable iff (!rst_n)
    ingress_reassembly_hold_valid && (ingress_reassembly_hold.op == HOLE_REFUSE_JOIN));

  cover_ingress_off_join :
  cover property (@(posedge clk) disable iff (!rst_n)
    ingress_reassembly_hold_valid && (ingress_reassembly_hold.op == HOLE_REFUSE_JOIN)
    && !reassembly_s3);

  cover_ingress_refused_no_entry :
  cover property (@(posedge clk) disable iff (!rst_n)
    lookup_s3 && !found && ahead_s3 && !reassembly_ingress_room_new);

  cover_ingress_refused_no_room :
  cover property (@(posedge clk) disable iff (!rst_n)
    holding && ahead_s3 && contiguous && !reassembly_ingress_room_append);

endmodule

bind dmsn_ingress dmsn_ingress_hold_checker u_ingress_hold_checker (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .reassembly_s3                 (reassembly_s3),
    .valid_s3                      (valid_s3),
    .first_s3                      (beat_s3.first),
    .released_s3                   (beat_s3.released),
    .seq_s3                        (beat_s3.user.seq),
    .divert_s3                     (divert_s3),
    .refused                       (refused),
    .lookup_s3                     (lookup_s3),
    .zero_s3                       (zero_s3),
    .ahead_s3                      (ahead_s3),
    .reassembly_ingress_found      (reassembly_ingress_found),
    .reassembly_ingress_hole       (reassembly_ingress_hole),
    .reassembly_ingress_room_new   (reassembly_ingress_room_new),
    .reassembly_ingress_room_append(reassembly_ingress_room_append),
    .ingress_reassembly_hold_valid (ingress_reassembly_hold_valid),
    .ingress_reassembly_hold       (ingress_reassembly_hold),
    .ingress_reassembly_write_valid(ingress_reassembly_write_valid)
);
