// ============================================================================
// dmsn_ram_1r1w.sv : one read, one write port RAM wrapper
// ============================================================================

// Read data appears one cycle after the read enable. A read of the address
// written in the same cycle returns the old data, so callers that need the
// new value must forward it themselves. MACRO_DEPTH picks the register file
// under DMSN_MACROS: 64 tiles onto 64 x 64 macros, and 128 maps an array of
// at most 64 bits per word onto 128 x 64 macros.
module dmsn_ram_1r1w #(
    parameter int DEPTH       = 64,
    parameter int WIDTH       = 64,
    parameter int MACRO_DEPTH = 64
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic                     read_enable,
    input  logic [$clog2(DEPTH)-1:0] read_address,
    output logic [        WIDTH-1:0] read_data
);

  if (MACRO_DEPTH != 64 && MACRO_DEPTH != 128) begin : g_macro_check
    $error("register file depth must be 64 or 128");
  end

  localparam int TOTAL_BITS = DEPTH * WIDTH;

  // Macros are instantiated only in builds that define DMSN_MACROS
`ifdef DMSN_MACROS
  localparam bit MACROS = 1'b1;

  if (TOTAL_BITS >= 4096) begin : g_macro
    localparam int ADDRESS_BITS = $clog2(DEPTH);
    localparam int MACRO_ADDRESS_BITS = $clog2(MACRO_DEPTH);
    localparam int MACRO_WIDTH = 64;
    localparam int ROW_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMN_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PADDED_WIDTH = COLUMN_TILES * MACRO_WIDTH;
    localparam int ROW_BITS = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;

    if (MACRO_DEPTH == 128 && (WIDTH > MACRO_WIDTH || DEPTH % MACRO_DEPTH != 0)) begin : g_tall_check
      $error("128 x 64 register files take whole 128-word rows of at most 64 bits");
    end

    logic [PADDED_WIDTH-1:0] write_padded;
    localparam int ROW_SLOTS = 1 << ROW_BITS;

    // Tiles padded to a power of two so the read select cannot pass the end
    logic [ROW_SLOTS-1:0][PADDED_WIDTH-1:0] tile_data;
    logic [ROW_BITS-1:0] read_row_q;

    logic [MACRO_ADDRESS_BITS-1:0] macro_read_address;
    logic [MACRO_ADDRESS_BITS-1:0] macro_write_address;

    assign write_padded = PADDED_WIDTH'(write_data);
    assign macro_read_address = MACRO_ADDRESS_BITS'(read_address);
    assign macro_write_address = MACRO_ADDRESS_BITS'(write_address);

    for (genvar row = 0; row < ROW_TILES; row++) begin : g_row
      logic row_write;
      logic row_read;
      if (ROW_TILES > 1) begin : g_select
        assign row_write =
            write_enable && (write_address[ADDRESS_BITS-1:MACRO_ADDRESS_BITS] == row);
        assign row_read = read_enable && (read_address[ADDRESS_BITS-1:MACRO_ADDRESS_BITS] == row);
      end else begin : g_single
        assign row_write = write_enable;
        assign row_read  = read_enable;
      end
      for (genvar column = 0; column < COLUMN_TILES; column++) begin : g_column
        if (MACRO_DEPTH == 128) begin : g_tall
          fakeregfile_128x64 u_macro (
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
        end else begin : g_square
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
    end

    for (genvar row = ROW_TILES; row < ROW_SLOTS; row++) begin : g_row_pad
      assign tile_data[row] = '0;
    end

    if (ROW_TILES > 1) begin : g_row_select
      always_ff @(posedge clk) begin
        if (read_enable) begin
          read_row_q <= ROW_BITS'(read_address[ADDRESS_BITS-1:MACRO_ADDRESS_BITS]);
        end
      end
    end else begin : g_row_fixed
      assign read_row_q = '0;
    end

    assign read_data = tile_data[read_row_q][WIDTH-1:0];
  end
`else
  localparam bit MACROS = 1'b0;
`endif

  if (!MACROS || TOTAL_BITS < 4096) begin : g_flops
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
