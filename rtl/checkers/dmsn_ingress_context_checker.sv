// ============================================================================
// dmsn_ingress_context_checker.sv : flow context forwarding distance and commit covers
// ============================================================================

module dmsn_ingress_context_checker
  import dmsn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic divert_s3,
    input logic context_open_s2,
    input logic context_commit_s3,
    input logic context_commit_s4,
    input logic context_behind_packet,
    input logic context_behind_unchanged,
    input logic context_zero_unchanged
);

  // ==========================================================================
  // Flow context forwarding distance
  // ==========================================================================

  // The rate match keeps a packet's commit at least HEADER_BEATS + 3 stages
  // ahead of the next first beat, which the forwarding relies on
  no_commit_at_stage_3 :
  assert property (@(posedge clk) disable iff (!rst_n) context_open_s2 |-> !context_commit_s3);

  no_commit_at_stage_4 :
  assert property (@(posedge clk) disable iff (!rst_n)
    context_open_s2 && (HEADER_BEATS > 1) |-> !context_commit_s4);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  logic scanned_commit;

  assign scanned_commit = context_commit_s3 && !divert_s3;

  cover_ingress_behind_unchanged :
  cover property (@(posedge clk) disable iff (!rst_n) scanned_commit && context_behind_unchanged);

  cover_ingress_behind_restart :
  cover property (@(posedge clk) disable iff (!rst_n)
    scanned_commit && context_behind_packet && !context_behind_unchanged);

  cover_ingress_zero_bytes :
  cover property (@(posedge clk) disable iff (!rst_n) scanned_commit && context_zero_unchanged);

endmodule

bind dmsn_flow_context dmsn_ingress_context_checker u_ingress_context_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .divert_s3               (ingress_context_divert_s3),
    .context_open_s2         (open_s2),
    .context_commit_s3       (commit_valid_s3),
    .context_commit_s4       (commit_valid_s4),
    .context_behind_packet   (behind_packet),
    .context_behind_unchanged(behind_unchanged),
    .context_zero_unchanged  (zero_unchanged)
);
