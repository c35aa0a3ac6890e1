// ============================================================================
// after_reset.sv : reassembly outputs in the first cycles after reset
// ============================================================================

// ENTRIES is the hole entry count of the layout build, which the jobs read
module reassembly_after_reset #(
    parameter int ENTRIES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic hold_valid
);

  logic               started = 1'b0;
  logic [        1:0] since_reset = 2'd0;
  logic               holding;
  logic               found;
  logic [ENTRIES-1:0] entries;

  always @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      since_reset <= 2'd0;
    end else if (since_reset != 2'd3) begin
      since_reset <= since_reset + 2'd1;
    end
  end

  // Ingress sends a hold request at S3 for a lookup made at S1, and its stage
  // valids are reset, so no request comes in the first two cycles after reset
  always @* begin
    if (!started) assume (!rst_n);
    if (rst_n && (since_reset < 2'd2)) assume (!hold_valid);
  end

  // Masking terms
  always @* begin
    if (!rst_n || (since_reset == 2'd0)) assert (!holding);
    if (rst_n && (since_reset == 2'd1)) assert (!found);
    if (!rst_n || (since_reset < 2'd3)) assert (entries == '0);
  end

  dmsn_reassembly u_unit (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .ingress_reassembly_hold_valid(hold_valid),
      .reassembly_ingress_holding_s2(holding),
      .reassembly_ingress_found     (found),
      .entry_valid_q                (entries)
  );

endmodule
