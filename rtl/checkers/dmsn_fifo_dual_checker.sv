// ============================================================================
// dmsn_fifo_dual_checker.sv : dual-push FIFO occupancy assertions
// ============================================================================

module dmsn_fifo_dual_checker #(
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [                1:0] push,
    input logic                       pop,
    input logic                       pop_valid,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(count) + int'(push[0]) + int'(push[1]) - int'(pop) <= DEPTH);

  pop_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> pop_valid);

  count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 int'(count) == int'($past(
      count
  )) + int'($past(
      push[0]
  )) + int'($past(
      push[1]
  )) - int'($past(
      pop
  )));

  empty_means_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != '0));

  two_pushes :
  cover property (@(posedge clk) disable iff (!rst_n) push == 2'b11);

endmodule

bind dmsn_fifo_dual dmsn_fifo_dual_checker #(
    .DEPTH(DEPTH)
) u_fifo_dual_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .pop      (pop),
    .pop_valid(pop_valid),
    .count    (count)
);
