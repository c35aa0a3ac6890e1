// ============================================================================
// dmsn_common_checkers.sv : handshake and FIFO assertions
// ============================================================================

// Valid/ready channel: a stalled transfer holds its valid and payload
module dmsn_handshake_checker #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);

  valid_known : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid));

  valid_held : assert property (@(posedge clk) disable iff (!rst_n)
    valid && !ready |=> valid);

  payload_held : assert property (@(posedge clk) disable iff (!rst_n)
    valid && !ready |=> $stable(payload));

endmodule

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

  count_in_range : assert property (@(posedge clk) disable iff (!rst_n)
    count <= ($clog2(DEPTH + 1))'(DEPTH));

  count_tracks : assert property (@(posedge clk) disable iff (!rst_n)
    ##1 count == $past(count) + ($past(push_valid && push_ready) ? 1 : 0)
                              - ($past(pop_valid && pop_ready) ? 1 : 0));

  empty_means_invalid : assert property (@(posedge clk) disable iff (!rst_n)
    (count == 0) |-> !pop_valid);

  full_means_not_ready : assert property (@(posedge clk) disable iff (!rst_n)
    (count == ($clog2(DEPTH + 1))'(DEPTH)) |-> !push_ready);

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
