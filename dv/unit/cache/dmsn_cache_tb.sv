// ============================================================================
// dmsn_cache_tb.sv : record cache with its AXI read port
// ============================================================================

module dmsn_cache_tb
  import dmsn_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [AXI_ADDR_BITS-1:0] table_base,
    input  logic [AXI_ADDR_BITS-1:0] table_base1,
    output logic                     init_done,

    // Lookups
    input  logic [                1:0] lookup_valid,
    input  logic [$bits(lookup_t)-1:0] lookup_0,
    input  logic [$bits(lookup_t)-1:0] lookup_1,
    output logic                       lookup_ready,

    // Results
    output logic                           result_valid_0,
    output logic [    $bits(lookup_t)-1:0] result_lookup_0,
    output logic                           result_error_0,
    output logic [RECORD_KEPT_BYTES*8-1:0] result_data_0,
    output logic                           result_valid_1,
    output logic [    $bits(lookup_t)-1:0] result_lookup_1,
    output logic                           result_error_1,
    output logic [RECORD_KEPT_BYTES*8-1:0] result_data_1,

    // Invalidation
    input  logic                   invalidate_valid,
    input  logic [RECORD_BITS-1:0] invalidate_record,
    output logic                   invalidate_ready,
    output logic                   invalidate_done,

    // Ring reads
    input  logic                     ring_valid,
    input  logic [AXI_ADDR_BITS-1:0] ring_addr,
    input  logic [              7:0] ring_len,
    output logic                     ring_ready,
    output logic                     ring_data_valid,
    output logic [AXI_DATA_BITS-1:0] ring_data,
    output logic                     ring_last,
    output logic                     ring_error,

    // AXI4 read master
    output logic [  AXI_ID_BITS-1:0] m_axi_arid,
    output logic [AXI_ADDR_BITS-1:0] m_axi_araddr,
    output logic [              7:0] m_axi_arlen,
    output logic [              2:0] m_axi_arsize,
    output logic [              1:0] m_axi_arburst,
    output logic [              3:0] m_axi_arcache,
    output logic [              2:0] m_axi_arprot,
    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,
    input  logic [  AXI_ID_BITS-1:0] m_axi_rid,
    input  logic [AXI_DATA_BITS-1:0] m_axi_rdata,
    input  logic [              1:0] m_axi_rresp,
    input  logic                     m_axi_rlast,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready,

    // Channel 1, idle in a one-channel build
    output logic [ AXI1_ID_BITS-1:0] m_axi1_arid,
    output logic [AXI_ADDR_BITS-1:0] m_axi1_araddr,
    output logic [              7:0] m_axi1_arlen,
    output logic [              2:0] m_axi1_arsize,
    output logic [              1:0] m_axi1_arburst,
    output logic [              3:0] m_axi1_arcache,
    output logic [              2:0] m_axi1_arprot,
    output logic                     m_axi1_arvalid,
    input  logic                     m_axi1_arready,
    input  logic [ AXI1_ID_BITS-1:0] m_axi1_rid,
    input  logic [AXI_DATA_BITS-1:0] m_axi1_rdata,
    input  logic [              1:0] m_axi1_rresp,
    input  logic                     m_axi1_rlast,
    input  logic                     m_axi1_rvalid,
    output logic                     m_axi1_rready,

    // Counter steps
    output logic [COUNT_STEP_BITS-1:0] cache_hits,
    output logic [COUNT_STEP_BITS-1:0] cache_misses,
    output logic [COUNT_STEP_BITS-1:0] dram_reads,
    output logic [COUNT_STEP_BITS-1:0] dram_errors,
    output logic [COUNT_STEP_BITS-1:0] dram1_reads,
    output logic [COUNT_STEP_BITS-1:0] dram1_errors,
    output logic                       dram_error_cause,
    output logic                       dram1_error_cause,
    output logic [COUNT_STEP_BITS-1:0] ways_retired,
    output logic [               31:0] retired_register,

    // Parity
    input  logic                             scrub_enable,
    output logic [      COUNT_STEP_BITS-1:0] tag_parity_errors,
    output logic [      COUNT_STEP_BITS-1:0] data_parity_errors,
    output logic [      COUNT_STEP_BITS-1:0] scrub_passes,
    output logic                             parity_corrected,
    output logic                             parity_hard,
    output logic [$bits(parity_event_t)-1:0] parity_event
);

  lookup_t        [         1:0]                    tracker_cache_lookup;
  record_lane_t   [         1:0]                    cache_compare_lane;
  logic           [CHANNELS-1:0]                    cache_axi_valid;
  fill_id_t       [CHANNELS-1:0]                    cache_axi_id;
  record_t        [CHANNELS-1:0]                    cache_axi_record;
  logic           [CHANNELS-1:0]                    axi_cache_ready;
  logic           [CHANNELS-1:0]                    axi_cache_valid;
  fill_id_t       [CHANNELS-1:0]                    axi_cache_id;
  logic           [CHANNELS-1:0][AXI_DATA_BITS-1:0] axi_cache_data;
  logic           [CHANNELS-1:0]                    axi_cache_last;
  logic           [CHANNELS-1:0]                    axi_cache_error;
  counter_steps_t                                   cache_counts;
  logic                                             cache_ingress_fill_pending;
  counter_steps_t [CHANNELS-1:0]                    axi_counts;
  causes_t        [CHANNELS-1:0]                    axi_causes;
  causes_t                                          cache_causes;
  parity_event_t                                    cache_regs_parity_event;
  cache_retired_t                                   cache_regs_retired;

  assign tracker_cache_lookup[0] = lookup_t'(lookup_0);
  assign tracker_cache_lookup[1] = lookup_t'(lookup_1);

  dmsn_cache u_cache (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .cache_init_done                (init_done),
      .tracker_cache_valid            (lookup_valid),
      .tracker_cache_lookup           (tracker_cache_lookup),
      .cache_tracker_ready            (lookup_ready),
      .cache_compare_lane             (cache_compare_lane),
      .command_cache_invalidate_valid (invalidate_valid),
      .command_cache_invalidate_record(invalidate_record),
      .cache_command_invalidate_ready (invalidate_ready),
      .cache_command_invalidate_done  (invalidate_done),
      .cache_axi_valid                (cache_axi_valid),
      .cache_axi_id                   (cache_axi_id),
      .cache_axi_record               (cache_axi_record),
      .axi_cache_ready                (axi_cache_ready),
      .axi_cache_valid                (axi_cache_valid),
      .axi_cache_id                   (axi_cache_id),
      .axi_cache_data                 (axi_cache_data),
      .axi_cache_last                 (axi_cache_last),
      .axi_cache_error                (axi_cache_error),
      .regs_cache_scrub_enable        (scrub_enable),
      .cache_counts                   (cache_counts),
      .cache_causes                   (cache_causes),
      .cache_regs_parity_event        (cache_regs_parity_event),
      .cache_regs_retired             (cache_regs_retired),
      .cache_ingress_fill_pending     (cache_ingress_fill_pending)
  );

  dmsn_axi_read #(
      .CHANNEL(0)
  ) u_axi_read (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_axi_table_base(table_base),
      .cache_axi_valid    (cache_axi_valid[0]),
      .cache_axi_id       (cache_axi_id[0]),
      .cache_axi_record   (cache_axi_record[0]),
      .axi_cache_ready    (axi_cache_ready[0]),
      .axi_cache_valid    (axi_cache_valid[0]),
      .axi_cache_id       (axi_cache_id[0]),
      .axi_cache_data     (axi_cache_data[0]),
      .axi_cache_last     (axi_cache_last[0]),
      .axi_cache_error    (axi_cache_error[0]),
      .command_axi_valid  (ring_valid),
      .command_axi_addr   (ring_addr),
      .command_axi_len    (ring_len),
      .axi_command_ready  (ring_ready),
      .axi_command_valid  (ring_data_valid),
      .axi_command_data   (ring_data),
      .axi_command_last   (ring_last),
      .axi_command_error  (ring_error),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .axi_counts         (axi_counts[0]),
      .axi_causes         (axi_causes[0])
  );

  if (CHANNELS > 1) begin : g_channel1
    logic                     ring_ready_unused;
    logic                     ring_valid_unused;
    logic [AXI_DATA_BITS-1:0] ring_data_unused;
    logic                     ring_last_unused;
    logic                     ring_error_unused;

    dmsn_axi_read #(
        .CHANNEL(1)
    ) u_axi_read1 (
        .clk                (clk),
        .rst_n              (rst_n),
        .regs_axi_table_base(table_base1),
        .cache_axi_valid    (cache_axi_valid[1]),
        .cache_axi_id       (cache_axi_id[1]),
        .cache_axi_record   (cache_axi_record[1]),
        .axi_cache_ready    (axi_cache_ready[1]),
        .axi_cache_valid    (axi_cache_valid[1]),
        .axi_cache_id       (axi_cache_id[1]),
        .axi_cache_data     (axi_cache_data[1]),
        .axi_cache_last     (axi_cache_last[1]),
        .axi_cache_error    (axi_cache_error[1]),
        .command_axi_valid  (1'b0),
        .command_axi_addr   ('0),
        .command_axi_len    ('0),
        .axi_command_ready  (ring_ready_unused),
        .axi_command_valid  (ring_valid_unused),
        .axi_command_data   (ring_data_unused),
        .axi_command_last   (ring_last_unused),
        .axi_command_error  (ring_error_unused),
        .m_axi_arid         (m_axi1_arid),
        .m_axi_araddr       (m_axi1_araddr),
        .m_axi_arlen        (m_axi1_arlen),
        .m_axi_arsize       (m_axi1_arsize),
        .m_axi_arburst      (m_axi1_arburst),
        .m_axi_arcache      (m_axi1_arcache),
        .m_axi_arprot       (m_axi1_arprot),
        .m_axi_arvalid      (m_axi1_arvalid),
        .m_axi_arready      (m_axi1_arready),
        .m_axi_rid          (m_axi1_rid),
        .m_axi_rdata        (m_axi1_rdata),
        .m_axi_rresp        (m_axi1_rresp),
        .m_axi_rlast        (m_axi1_rlast),
        .m_axi_rvalid       (m_axi1_rvalid),
        .m_axi_rready       (m_axi1_rready),
        .axi_counts         (axi_counts[1]),
        .axi_causes         (axi_causes[1])
    );

    assign dram1_reads = axi_counts[1][COUNT_DRAM1_READS];
    assign dram1_errors = axi_counts[1][COUNT_DRAM1_ERRORS];
    assign dram1_error_cause = axi_causes[1][CAUSE_DRAM_ERROR];
  end else begin : g_one_channel
    assign m_axi1_arid    = '0;
    assign m_axi1_araddr  = '0;
    assign m_axi1_arlen   = '0;
    assign m_axi1_arsize  = '0;
    assign m_axi1_arburst = '0;
    assign m_axi1_arcache = '0;
    assign m_axi1_arprot  = '0;
    assign m_axi1_arvalid = 1'b0;
    assign m_axi1_rready  = 1'b0;
    assign dram1_reads    = '0;
    assign dram1_errors   = '0;
    assign dram1_error_cause = 1'b0;
  end

  assign result_valid_0     = cache_compare_lane[0].valid;
  assign result_lookup_0    = cache_compare_lane[0].lookup;
  assign result_error_0     = cache_compare_lane[0].error;
  assign result_data_0      = cache_compare_lane[0].data;
  assign result_valid_1     = cache_compare_lane[1].valid;
  assign result_lookup_1    = cache_compare_lane[1].lookup;
  assign result_error_1     = cache_compare_lane[1].error;
  assign result_data_1      = cache_compare_lane[1].data;

  assign cache_hits         = cache_counts[COUNT_CACHE_HITS];
  assign cache_misses       = cache_counts[COUNT_CACHE_MISSES];
  assign dram_reads         = axi_counts[0][COUNT_DRAM_READS];
  assign dram_errors        = axi_counts[0][COUNT_DRAM_ERRORS];
  assign dram_error_cause   = axi_causes[0][CAUSE_DRAM_ERROR];
  assign ways_retired       = cache_counts[COUNT_CACHE_RETIRED];
  assign retired_register   = cache_regs_retired;

  assign tag_parity_errors  = cache_counts[COUNT_CACHE_TAG_PARITY];
  assign data_parity_errors = cache_counts[COUNT_CACHE_DATA_PARITY];
  assign scrub_passes       = cache_counts[COUNT_CACHE_SCRUBS];
  assign parity_corrected   = cache_causes[CAUSE_PARITY_CORRECTED];
  assign parity_hard        = cache_causes[CAUSE_PARITY_HARD];
  assign parity_event       = cache_regs_parity_event;

endmodule
