// ============================================================================
// dmsn_ram_2r1w.sv : two read ports from two written copies
// ============================================================================

module dmsn_ram_2r1w #(
    parameter int DEPTH       = 64,
    parameter int WIDTH       = 64,
    parameter int MACRO_DEPTH = 64
) (
    input  logic                                        clk,
    input  logic                                        write_enable,
    input  logic [$clog2(DEPTH)-1:0]                    write_address,
    input  logic [        WIDTH-1:0]                    write_data,
    input  logic [              1:0]                    read_enable,
    input  logic [              1:0][$clog2(DEPTH)-1:0] read_address,
    output logic [              1:0][        WIDTH-1:0] read_data
);

  for (genvar port = 0; port < 2; port++) begin : g_copy
    dmsn_ram_1r1w #(
        .DEPTH      (DEPTH),
        .WIDTH      (WIDTH),
        .MACRO_DEPTH(MACRO_DEPTH)
    ) u_copy (
        .clk          (clk),
        .write_enable (write_enable),
        .write_address(write_address),
        .write_data   (write_data),
        .read_enable  (read_enable[port]),
        .read_address (read_address[port]),
        .read_data    (read_data[port])
    );
  end

endmodule
