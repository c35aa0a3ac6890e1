// ============================================================================
// dmsn_hash_checker.sv : hash unit assertions
// ============================================================================

module dmsn_hash_checker #(
    parameter int LATENCY = 2
) (
    input logic clk,
    input logic rst_n,
    input logic window_hash_valid,
    input logic hash_bloom_valid
);

  valid_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(window_hash_valid));

  valid_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(hash_bloom_valid));

  // Fixed latency, no stall
  beat_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_hash_valid |-> ##LATENCY hash_bloom_valid);

  no_beat_made :
  assert property (@(posedge clk) disable iff (!rst_n)
    !window_hash_valid |-> ##LATENCY !hash_bloom_valid);

endmodule

bind dmsn_hash dmsn_hash_checker u_hash_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .window_hash_valid(window_hash_valid),
    .hash_bloom_valid (hash_bloom_valid)
);
