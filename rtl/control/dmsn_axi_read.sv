// ============================================================================
// dmsn_axi_read.sv : read-only AXI4 master of one DRAM channel
// ============================================================================

module dmsn_axi_read
  import dmsn_pkg::*;
#(
    parameter int CHANNEL = 0,
    parameter int ID_BITS = (CHANNEL == 0) ? AXI_ID_BITS : AXI1_ID_BITS
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [AXI_ADDR_BITS-1:0] regs_axi_table_base,

    // Record fills
    input  logic                         cache_axi_valid,
    input  fill_id_t                     cache_axi_id,
    input  record_t                      cache_axi_record,
    output logic                         axi_cache_ready,
    output logic                         axi_cache_valid,
    output fill_id_t                     axi_cache_id,
    output logic     [AXI_DATA_BITS-1:0] axi_cache_data,
    output logic                         axi_cache_last,
    output logic                         axi_cache_error,

    // Ring reads, channel 0 only
    input  logic                     command_axi_valid,
    input  logic [AXI_ADDR_BITS-1:0] command_axi_addr,
    input  logic [              7:0] command_axi_len,
    output logic                     axi_command_ready,
    output logic                     axi_command_valid,
    output logic [AXI_DATA_BITS-1:0] axi_command_data,
    output logic                     axi_command_last,
    output logic                     axi_command_error,

    // AXI4 read master
    output logic [      ID_BITS-1:0] m_axi_arid,
    output logic [AXI_ADDR_BITS-1:0] m_axi_araddr,
    output logic [              7:0] m_axi_arlen,
    output logic [              2:0] m_axi_arsize,
    output logic [              1:0] m_axi_arburst,
    output logic [              3:0] m_axi_arcache,
    output logic [              2:0] m_axi_arprot,
    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,
    input  logic [      ID_BITS-1:0] m_axi_rid,
    input  logic [AXI_DATA_BITS-1:0] m_axi_rdata,
    input  logic [              1:0] m_axi_rresp,
    input  logic                     m_axi_rlast,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready,

    output counter_steps_t axi_counts,
    output causes_t        axi_causes
);

  localparam bit RING_READS = (CHANNEL == 0);
  localparam int HALF_BITS = AXI_ADDR_BITS / 2;
  localparam int RECORD_SHIFT = $clog2(RECORD_BYTES);
  localparam int INTERLEAVE_SHIFT = (CHANNELS > 1) ? 1 : 0;
  localparam logic [7:0] FILL_LEN = 8'(RECORD_BEATS - 1);
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(AXI_DATA_BITS / 8));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;
  localparam logic [ID_BITS-1:0] RING_ARID = '1;

  localparam int READS_COUNTER = (CHANNEL == 0) ? int'(COUNT_DRAM_READS) : int'(COUNT_DRAM1_READS);
  localparam int BEATS_COUNTER = (CHANNEL == 0) ? int'(COUNT_DRAM_BEATS) : int'(COUNT_DRAM1_BEATS);
  localparam int ERRORS_COUNTER =
      (CHANNEL == 0) ? int'(COUNT_DRAM_ERRORS) : int'(COUNT_DRAM1_ERRORS);

  // ==========================================================================
  // Build checks
  // ==========================================================================

  if (CHANNEL < 0 || CHANNEL >= CHANNELS) begin : g_channel_check
    $error("channel number outside the build's channels");
  end
  if (ID_BITS < FILL_BITS || (RING_READS && ID_BITS == FILL_BITS)) begin : g_id_check
    $error("AXI ID too narrow for the fill IDs and the ring ID");
  end

  // ==========================================================================
  // Fill address, low half
  // ==========================================================================

  // The 64-bit address add is split over two stages: the low half with its
  // carry here, the high half when the request is loaded into AR. Both
  // halves of the base are taken here, so that a base write landing between
  // the two stages cannot give an address mixed from two values.
  logic                     fill_valid_q;
  fill_id_t                 fill_id_q;
  logic     [  HALF_BITS:0] fill_low_q;
  logic     [HALF_BITS-1:0] fill_base_high_q;
  record_t                  fill_index;
  logic                     fill_take;
  logic                     fill_advance;

  assign axi_cache_ready = !fill_valid_q || fill_advance;
  assign fill_take = cache_axi_valid && axi_cache_ready;

  // Two-channel builds interleave records by bit 0, so each channel's table
  // holds every other record
  assign fill_index = cache_axi_record >> INTERLEAVE_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
    end else if (axi_cache_ready) begin
      fill_valid_q <= cache_axi_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_take) begin
      fill_id_q <= cache_axi_id;
      fill_low_q <= (HALF_BITS + 1)'(regs_axi_table_base[HALF_BITS-1:0])
                  + (HALF_BITS + 1)'({fill_index, RECORD_SHIFT'(0)});
      fill_base_high_q <= regs_axi_table_base[AXI_ADDR_BITS-1:HALF_BITS];
    end
  end

  // ==========================================================================
  // AR arbitration and register
  // ==========================================================================

  logic                     ar_valid_q;
  logic [      ID_BITS-1:0] ar_id_q;
  logic [AXI_ADDR_BITS-1:0] ar_addr_q;
  logic [              7:0] ar_len_q;
  logic                     ar_load;
  logic                     command_request;
  logic                     command_first_q;
  logic                     grant_command;
  logic                     grant_fill;
  logic [    HALF_BITS-1:0] fill_high;

  assign ar_load = !ar_valid_q || m_axi_arready;
  assign command_request = RING_READS && command_axi_valid;

  // Round robin between the two requesters
  always_comb begin
    grant_command = 1'b0;
    grant_fill = 1'b0;
    if (ar_load) begin
      if (command_request && (command_first_q || !fill_valid_q)) begin
        grant_command = 1'b1;
      end else if (fill_valid_q) begin
        grant_fill = 1'b1;
      end
    end
  end

  assign fill_advance = grant_fill;
  assign axi_command_ready = grant_command;
  assign fill_high = fill_base_high_q + HALF_BITS'(fill_low_q[HALF_BITS]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      command_first_q <= 1'b0;
    end else begin
      if (ar_load) begin
        ar_valid_q <= grant_command || grant_fill;
      end
      if (grant_command || grant_fill) begin
        command_first_q <= grant_fill;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant_command) begin
      ar_id_q   <= RING_ARID;
      ar_addr_q <= command_axi_addr;
      ar_len_q  <= command_axi_len;
    end else if (grant_fill) begin
      ar_id_q   <= ID_BITS'(fill_id_q);
      ar_addr_q <= {fill_high, fill_low_q[HALF_BITS-1:0]};
      ar_len_q  <= FILL_LEN;
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid = ar_id_q;
  assign m_axi_araddr = ar_addr_q;
  assign m_axi_arlen = ar_len_q;
  assign m_axi_arsize = BEAT_SIZE;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arcache = CACHE_MODIFIABLE;
  assign m_axi_arprot = 3'b000;

  // ==========================================================================
  // R routing
  // ==========================================================================

  logic                         rready_q;
  logic                         beat_take;
  logic                         beat_ring;
  logic                         beat_error;
  logic                         cache_valid_q;
  logic                         command_valid_q;
  fill_id_t                     beat_id_q;
  logic     [AXI_DATA_BITS-1:0] beat_data_q;
  logic                         beat_last_q;
  logic                         beat_error_q;

  assign m_axi_rready = rready_q;
  assign beat_take = m_axi_rvalid && rready_q;
  assign beat_ring = RING_READS && (m_axi_rid == RING_ARID);
  assign beat_error = (m_axi_rresp != 2'b00);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
      cache_valid_q <= 1'b0;
      command_valid_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
      cache_valid_q <= beat_take && !beat_ring;
      command_valid_q <= beat_take && beat_ring;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      beat_id_q    <= m_axi_rid[FILL_BITS-1:0];
      beat_data_q  <= m_axi_rdata;
      beat_last_q  <= m_axi_rlast;
      beat_error_q <= beat_error;
    end
  end

  assign axi_cache_valid = cache_valid_q;
  assign axi_cache_id = beat_id_q;
  assign axi_cache_data = beat_data_q;
  assign axi_cache_last = beat_last_q;
  assign axi_cache_error = beat_error_q;

  assign axi_command_valid = command_valid_q;
  assign axi_command_data = beat_data_q;
  assign axi_command_last = beat_last_q;
  assign axi_command_error = beat_error_q;

  // A channel without ring reads sees only fill IDs, below FILLS
  if (!RING_READS) begin : g_fills_only
    wire ring_unused;
    assign ring_unused = ^{command_axi_valid, command_axi_addr, command_axi_len};
    if (ID_BITS > FILL_BITS) begin : g_id_high
      wire id_high_unused;
      assign id_high_unused = ^m_axi_rid[ID_BITS-1:FILL_BITS];
    end
  end

  // ==========================================================================
  // Counters and interrupt cause
  // ==========================================================================

  logic read_count_q;
  logic beat_count_q;
  logic error_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_count_q  <= 1'b0;
      beat_count_q  <= 1'b0;
      error_count_q <= 1'b0;
    end else begin
      read_count_q  <= m_axi_arvalid && m_axi_arready;
      beat_count_q  <= beat_take;
      error_count_q <= beat_take && beat_error;
    end
  end

  always_comb begin
    axi_counts = '0;
    axi_counts[READS_COUNTER] = COUNT_STEP_BITS'(read_count_q);
    axi_counts[BEATS_COUNTER] = COUNT_STEP_BITS'(beat_count_q);
    axi_counts[ERRORS_COUNTER] = COUNT_STEP_BITS'(error_count_q);
    axi_causes = '0;
    axi_causes[CAUSE_DRAM_ERROR] = error_count_q;
  end

endmodule
