// ============================================================================
// dmsn_ram_1r1w.sv : one read, one write port RAM wrapper
// ============================================================================

// Read data appears one cycle after the read enable. A read of the address
// written in the same cycle returns the old data, so callers that need the
// new value must forward it themselves.
module dmsn_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] write_address,
    input  logic [WIDTH-1:0]         write_data,
    input  logic                     read_enable,
    input  logic [$clog2(DEPTH)-1:0] read_address,
    output logic [WIDTH-1:0]         read_data
);

`ifdef DMSN_MACROS
  localparam int ADDRESS_BITS = $clog2(DEPTH);
  localparam int TOTAL_BITS = DEPTH * WIDTH;

  if (TOTAL_BITS >= 4096) begin : g_macro
    // Tile onto 64 x 64 register files
    localparam int MACRO_DEPTH = 64;
    localparam int MACRO_WIDTH = 64;
    localparam int ROW_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMN_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PADDED_WIDTH = COLUMN_TILES * MACRO_WIDTH;
    localparam int ROW_BITS = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;

    logic [PADDED_WIDTH-1:0] write_padded;
    localparam int ROW_SLOTS = 1 << ROW_BITS;

    // Tiles padded to a power of two so the read select cannot pass the end
    logic [ROW_SLOTS-1:0][PADDED_WIDTH-1:0] tile_data;
    logic [ROW_BITS-1:0] read_row_q;

    logic [5:0] macro_read_address;
    logic [5:0] macro_write_address;

    assign write_padded = PADDED_WIDTH'(write_data);
    assign macro_read_address = 6'(read_address);
    assign macro_write_address = 6'(write_address);

    for (genvar row = 0; row < ROW_TILES; row++) begin : g_row
      logic row_write;
      logic row_read;
      if (ROW_TILES > 1) begin : g_select
        assign row_write = write_enable && (write_address[ADDRESS_BITS-1:6] == row);
        assign row_read = read_enable && (read_address[ADDRESS_BITS-1:6] == row);
      end else begin : g_single
        assign row_write = write_enable;
        assign row_read = read_enable;
      end
      for (genvar column = 0; column < COLUMN_TILES; column++) begin : g_column
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (row_read),
            .raddr_in (macro_read_address),
            .rdata_out(tile_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (row_write),
            .waddr_in (macro_write_address),
            .wdata_in (write_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end

    for (genvar row = ROW_TILES; row < ROW_SLOTS; row++) begin : g_row_pad
      assign tile_data[row] = '0;
    end

    if (ROW_TILES > 1) begin : g_row_select
      always_ff @(posedge clk) begin
        if (read_enable) begin
          read_row_q <= ROW_BITS'(read_address[ADDRESS_BITS-1:6]);
        end
      end
    end else begin : g_row_fixed
      assign read_row_q = '0;
    end

    assign read_data = tile_data[read_row_q][WIDTH-1:0];
  end else begin : g_flops
`else
  if (1) begin : g_flops
`endif
    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data_q <= memory[read_address];
      end
    end

    assign read_data = read_data_q;
  end

endmodule
