// ============================================================================
// dmsn_reset_sync.sv : asynchronous assert, synchronous release
// ============================================================================

module dmsn_reset_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic async_rst_n,
    output logic sync_rst_n
);

  logic [STAGES-1:0] chain_q;

  always_ff @(posedge clk or negedge async_rst_n) begin
    if (!async_rst_n) begin
      chain_q <= '0;
    end else begin
      chain_q <= {chain_q[STAGES-2:0], 1'b1};
    end
  end

  assign sync_rst_n = chain_q[STAGES-1];

endmodule
