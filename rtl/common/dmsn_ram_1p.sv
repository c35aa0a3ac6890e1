// ============================================================================
// dmsn_ram_1p.sv : one-port RAM wrapper
// ============================================================================

// One access per cycle. Read data appears one cycle after a read and holds
// until the next read.
module dmsn_ram_1p #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] address,
    input  logic [WIDTH-1:0]         write_data,
    output logic [WIDTH-1:0]         read_data
);

  localparam int ADDRESS_BITS = $clog2(DEPTH);
  localparam int TOTAL_BITS = DEPTH * WIDTH;

`ifdef DMSN_MACROS
  if (TOTAL_BITS >= 4096) begin : g_macro
    // Tile onto 256 x 32 single-port macros
    localparam int MACRO_DEPTH = 256;
    localparam int MACRO_WIDTH = 32;
    localparam int ROW_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMN_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PADDED_WIDTH = COLUMN_TILES * MACRO_WIDTH;
    localparam int ROW_BITS = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;
    localparam int LOW_BITS = (ADDRESS_BITS < 8) ? ADDRESS_BITS : 8;

    logic [PADDED_WIDTH-1:0] write_padded;
    logic [ROW_TILES-1:0][PADDED_WIDTH-1:0] tile_data;
    logic [ROW_BITS-1:0] read_row_q;
    logic [7:0] macro_address;

    assign write_padded = PADDED_WIDTH'(write_data);
    assign macro_address = 8'(address[LOW_BITS-1:0]);

    for (genvar row = 0; row < ROW_TILES; row++) begin : g_row
      logic row_enable;
      if (ROW_TILES > 1) begin : g_select
        assign row_enable = enable && (address[ADDRESS_BITS-1:8] == row);
      end else begin : g_single
        assign row_enable = enable;
      end
      for (genvar column = 0; column < COLUMN_TILES; column++) begin : g_column
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (write),
            .addr_in(macro_address),
            .wd_in  (write_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (tile_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    if (ROW_TILES > 1) begin : g_row_select
      always_ff @(posedge clk) begin
        if (enable && !write) begin
          read_row_q <= ROW_BITS'(address[ADDRESS_BITS-1:8]);
        end
      end
    end else begin : g_row_fixed
      assign read_row_q = '0;
    end

    assign read_data = tile_data[read_row_q][WIDTH-1:0];
  end else begin : g_flops
`else
  begin : g_flops
`endif
    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk) begin
      if (enable && write) begin
        memory[address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_data_q <= memory[address];
      end
    end

    assign read_data = read_data_q;
  end

endmodule
