// ============================================================================
// dmsn_ingress_rate_checker.sv : rate match debt bound and allowance cover
// ============================================================================

module dmsn_ingress_rate_checker
  import dmsn_pkg::*;
(
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   accept,
    input logic                                                   in_last,
    input logic [$clog2(MISS_ALLOWANCE+2*REPORT_BEATS_MAX+1)-1:0] debt_q
);

  localparam int DEBT_BITS = $clog2(MISS_ALLOWANCE + 2 * REPORT_BEATS_MAX + 1);
  localparam logic [DEBT_BITS-1:0] ALLOWANCE = DEBT_BITS'(OUTPUT_ALLOWANCE);
  localparam logic [DEBT_BITS-1:0] DEBT_LIMIT = DEBT_BITS'(MISS_ALLOWANCE + REPORT_BEATS_MAX);

  debt_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) debt_q <= DEBT_LIMIT);

  // Charge taken at the allowance
  rate_match_within_allowance :
  cover property (@(posedge clk) disable iff (!rst_n) accept && in_last && (debt_q == ALLOWANCE));

endmodule

bind dmsn_rate_match dmsn_ingress_rate_checker u_ingress_rate_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .accept (accept),
    .in_last(accept_last),
    .debt_q (debt_q)
);
