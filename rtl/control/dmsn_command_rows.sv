// ============================================================================
// dmsn_command_rows.sv : extension rows in use
// ============================================================================

module dmsn_command_rows
  import dmsn_pkg::*;
  import dmsn_command_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [EXTENSION_BITS-1:0] engine_rows_row,
    output logic                      rows_engine_in_use,
    input  logic                      engine_rows_write,
    input  logic                      engine_rows_linked
);

  logic [EXTENSION_ROWS-1:0] in_use_q;

  assign rows_engine_in_use = in_use_q[engine_rows_row];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use_q <= '0;
    end else if (engine_rows_write) begin
      in_use_q[engine_rows_row] <= engine_rows_linked;
    end
  end

endmodule
