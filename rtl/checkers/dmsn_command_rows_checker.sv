// ============================================================================
// dmsn_command_rows_checker.sv : extension rows in use read by the engine
// ============================================================================

module dmsn_command_rows_checker
  import dmsn_pkg::*;
  import dmsn_command_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [EXTENSION_BITS-1:0] engine_rows_row,
    input logic                      rows_engine_in_use,
    input logic [EXTENSION_ROWS-1:0] in_use_q
);

  // The command checker and cover read a row's in-use bit through the engine
  in_use_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    rows_engine_in_use == in_use_q[engine_rows_row]);

endmodule

bind dmsn_command_rows dmsn_command_rows_checker u_command_rows_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .engine_rows_row   (engine_rows_row),
    .rows_engine_in_use(rows_engine_in_use),
    .in_use_q          (in_use_q)
);
