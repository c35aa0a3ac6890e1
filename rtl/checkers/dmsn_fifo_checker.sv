// ============================================================================
// dmsn_fifo_checker.sv : FIFO occupancy assertions
// ============================================================================

module dmsn_fifo_checker #(
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input logic                       push_ready,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam logic [$clog2(DEPTH+1)-1:0] FULL_COUNT = ($clog2(DEPTH + 1))'(DEPTH);

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= FULL_COUNT);

  count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 count == $past(
      count
  ) + ($past(
      push_valid && push_ready
  ) ? 1 : 0) - ($past(
      pop_valid && pop_ready
  ) ? 1 : 0));

  empty_means_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) (count == 0) |-> !pop_valid);

  full_means_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (count == FULL_COUNT) |-> !push_ready);

endmodule

bind dmsn_fifo dmsn_fifo_checker #(
    .DEPTH(DEPTH)
) u_fifo_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .count     (count)
);
