// ============================================================================
// dmsn_bloom_repair_checker.sv : filter scrub repair walk covers
// ============================================================================

module dmsn_bloom_repair_checker #(
    parameter int FILTER_COUNT = 9
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    repairing,
    input logic [FILTER_COUNT-1:0] deferred,
    input logic                    repair_valid,
    input logic                    repair_ready
);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  scrub_waits_for_clear :
  cover property (@(posedge clk) disable iff (!rst_n) deferred != '0);

  // ==========================================================================
  // Reset covers
  // ==========================================================================

  // A repair is under way from the visit that finds a failing word until the
  // settle ends, and its write is in the pipeline for the two cycles after
  // the write path takes it
  logic [1:0] repair_taken_q;
  logic       repair_in_progress;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_taken_q <= '0;
    end else begin
      repair_taken_q <= {repair_taken_q[0], repair_valid && repair_ready};
    end
  end

  assign repair_in_progress = repairing || (repair_taken_q != '0);

  // This takes no disable iff, because the reset itself is the event. Reset
  // is asserted between two clock edges, so the sequence holds when the last
  // edge before it saw the repair under way. The first edge after power-on
  // always samples rst_n low, so a random start state is never counted.
  reset_during_repair :
  cover property (@(posedge clk) rst_n && repair_in_progress ##1 !rst_n);

endmodule

bind dmsn_bloom_scrub dmsn_bloom_repair_checker #(
    .FILTER_COUNT(FILTER_COUNT)
) u_bloom_repair_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .repairing   (state != SCRUB_VISIT),
    .deferred    (deferred),
    .repair_valid(repair_valid),
    .repair_ready(repair_ready)
);
