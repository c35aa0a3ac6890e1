// ============================================================================
// dmsn_handshake_checker.sv : valid/ready channel assertions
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

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid));

  valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid);

  payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload));

endmodule
