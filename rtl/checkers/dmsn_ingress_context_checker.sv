// ============================================================================
// dmsn_ingress_context_checker.sv : flow context forwarding, commits and covers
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
    input logic context_zero_unchanged,

    // Configuration and the beat at ingress stage 1
    input logic                reassembly_enable,
    input seq_t                hold_window,
    input logic                valid_s1,
    input logic                first_s1,
    input logic [SEQ_BITS-1:0] seq_s1,

    // Control writes
    input logic                         sweeping,
    input logic                         control_write_enable,
    input logic [        FLOW_BITS-1:0] control_write_address,
    input logic [SEQ_BITS+CARRY_BITS:0] control_write_data
);

  localparam seq_t HALF_SEQ = seq_t'(1) << (SEQ_BITS - 1);
  localparam seq_t LARGEST_WINDOW = HALF_SEQ - seq_t'(LARGEST_PACKET) - seq_t'(1);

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
  // Expected sequence moves forward with reassembly on
  // ==========================================================================

  // Ingress stages 3 and 4, copied from the stage 1 ports. The ingress
  // checker holds the same copy against its own stages.
  logic                valid_s3;
  logic                first_s3;
  logic                valid_s4;
  logic                divert_s4;
  logic [SEQ_BITS-1:0] seq_s4;

  dmsn_ingress_stage_copy u_stages (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid_s1 (valid_s1),
      .first_s1 (first_s1),
      .seq_s1   (seq_s1),
      .divert_s3(divert_s3),
      .valid_s3 (valid_s3),
      .first_s3 (first_s3),
      .valid_s4 (valid_s4),
      .divert_s4(divert_s4),
      .seq_s4   (seq_s4)
  );

  // A copy of the valid bits and expected sequences written to the context
  logic [FLOWS-1:0] shadow_valid;
  seq_t             shadow_expected [FLOWS];
  logic             packet_enable_q;
  seq_t             packet_window_q;
  logic             write_valid;
  seq_t             write_expected;
  seq_t             old_expected;
  seq_t             ahead_distance;
  seq_t             behind_distance;
  logic             in_window;

  assign write_valid = control_write_data[SEQ_BITS+CARRY_BITS];
  assign write_expected = control_write_data[SEQ_BITS+CARRY_BITS-1:CARRY_BITS];
  assign old_expected = shadow_expected[control_write_address];
  assign ahead_distance = seq_s4 - old_expected;
  assign behind_distance = old_expected - seq_s4;
  assign in_window = (ahead_distance <= packet_window_q) || (behind_distance <= packet_window_q);

  always_ff @(posedge clk) begin
    if (control_write_enable) begin
      shadow_valid[control_write_address]    <= write_valid;
      shadow_expected[control_write_address] <= write_expected;
    end
    if (valid_s3 && first_s3) begin
      packet_enable_q <= reassembly_enable;
      packet_window_q <= hold_window;
    end
  end

  // The commit is written while the packet's last beat is at stage 4. Only
  // a segment farther than HOLD_WINDOW from a valid context may move it
  // backward. The window bound keeps window plus packet below 2^31.
  expected_never_backward :
  assert property (@(posedge clk) disable iff (!rst_n)
    control_write_enable && !sweeping && packet_enable_q
    && shadow_valid[control_write_address] && write_valid && in_window
    && (packet_window_q <= LARGEST_WINDOW)
    |-> (write_expected - old_expected) < HALF_SEQ);

  diverted_context_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
    control_write_enable && !sweeping |-> valid_s4 && !divert_s4);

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
    .context_zero_unchanged  (zero_unchanged),
    .reassembly_enable       (ingress_context_reassembly_s3),
    .hold_window             (ingress_context_hold_window),
    .valid_s1                (ingress_context_valid_s1),
    .first_s1                (ingress_context_first_s1),
    .seq_s1                  (ingress_context_seq_s1),
    .sweeping                (sweeping),
    .control_write_enable    (control_write_enable),
    .control_write_address   (control_write_address),
    .control_write_data      (control_write_data)
);
