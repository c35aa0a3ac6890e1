// ============================================================================
// dmsn_hash_checker.sv : hash unit assertions
// ============================================================================

module dmsn_hash_checker
  import dmsn_pkg::*;
#(
    parameter int LATENCY = 2
) (
    input logic          clk,
    input logic          rst_n,
    input logic          window_hash_valid,
    input logic          hash_bloom_valid,
    input class_family_t hash_bloom_family
);

  valid_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(window_hash_valid));

  valid_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(hash_bloom_valid));

  family_known :
  assert property (@(posedge clk) disable iff (!rst_n) hash_bloom_valid |-> !$isunknown(
      hash_bloom_family
  ));

  // Fixed latency, no stall
  beat_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_hash_valid |-> ##LATENCY hash_bloom_valid);

  no_beat_made :
  assert property (@(posedge clk) disable iff (!rst_n)
    !window_hash_valid |-> ##LATENCY !hash_bloom_valid);

  // Family covers
  family_b_probe :
  cover property (@(posedge clk) disable iff (!rst_n) hash_bloom_valid && (|hash_bloom_family));

  mixed_families :
  cover property (@(posedge clk) disable iff (!rst_n)
    hash_bloom_valid && (|hash_bloom_family) && !(&hash_bloom_family));

  all_family_b :
  cover property (@(posedge clk) disable iff (!rst_n) hash_bloom_valid && (&hash_bloom_family));

endmodule

bind dmsn_hash dmsn_hash_checker u_hash_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .window_hash_valid(window_hash_valid),
    .hash_bloom_valid (hash_bloom_valid),
    .hash_bloom_family(hash_bloom_family)
);
