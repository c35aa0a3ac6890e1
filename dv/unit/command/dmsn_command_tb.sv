// ============================================================================
// dmsn_command_tb.sv : command engine with flat testbench ports
// ============================================================================

module dmsn_command_tb
  import dmsn_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                init_done,
    input  logic                                engine_enable,
    input  logic [           AXI_ADDR_BITS-1:0] ring_base,
    input  logic [                         4:0] ring_size_log2,
    input  logic [                        15:0] ring_producer,
    input  logic                                restart,
    input  logic [      $bits(key_banks_t)-1:0] key,
    input  logic                                key_flush,
    output logic [                FAMILIES-1:0] key_claim,
    input  logic [                 FILTERS-1:0] bloom_family,
    input  logic [                 FILTERS-1:0] bloom_holds,
    output logic [                         1:0] status_state,
    output logic [                         3:0] status_error,
    output logic [                        15:0] status_consumer,
    output logic [                GEN_BITS-1:0] status_gen,
    output logic [     CLASSES*FILTER_BITS-1:0] status_map,
    output logic                                command_axi_valid,
    output logic [           AXI_ADDR_BITS-1:0] command_axi_addr,
    output logic [                         7:0] command_axi_len,
    input  logic                                axi_command_ready,
    input  logic                                axi_command_valid,
    input  logic [           AXI_DATA_BITS-1:0] axi_command_data,
    input  logic                                axi_command_last,
    input  logic                                axi_command_error,
    output logic                                bloom_valid,
    output logic [                         1:0] bloom_op,
    output logic [             FILTER_BITS-1:0] bloom_filter,
    output logic                                bloom_write_family,
    output logic [        HASHES*HASH_BITS-1:0] bloom_index,
    input  logic                                bloom_ready,
    input  logic                                bloom_set_done,
    input  logic                                bloom_set_failed,
    output logic                                tracker_valid,
    output logic                                tracker_write,
    output logic [                ROW_BITS-1:0] tracker_row,
    output logic [     $bits(bucket_row_t)-1:0] tracker_data,
    input  logic                                tracker_ready,
    input  logic                                tracker_read_valid,
    input  logic [     $bits(bucket_row_t)-1:0] tracker_read_data,
    output logic                                invalidate_valid,
    output logic [             RECORD_BITS-1:0] invalidate_record,
    input  logic                                invalidate_ready,
    input  logic                                invalidate_done,
    output logic [                GEN_BITS-1:0] ingress_generation,
    output logic [     CLASSES*FILTER_BITS-1:0] ingress_map,
    input  logic [     CLASSES*FILTER_BITS-1:0] map_active,
    output logic [COUNTERS*COUNT_STEP_BITS-1:0] counts,
    output logic [                  CAUSES-1:0] causes,
    output logic [                        31:0] build_buckets,
    output logic [                        31:0] build_extension_rows
);

  config_t         regs_config;
  engine_status_t  command_regs_status;
  filter_write_t   command_bloom_write;
  bucket_request_t command_tracker_request;
  filter_map_t     command_ingress_map;
  counter_steps_t  command_counts;
  causes_t         command_causes;

  always_comb begin
    regs_config                = '0;
    regs_config.engine_enable  = engine_enable;
    regs_config.ring_base      = ring_base;
    regs_config.ring_size_log2 = ring_size_log2;
    regs_config.ring_producer  = ring_producer;
    regs_config.chain_limit    = 8'd4;
    regs_config.drain_gen      = '1;
  end

  dmsn_command u_command (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .init_done                      (init_done),
      .regs_config                    (regs_config),
      .regs_command_restart           (restart),
      .command_regs_status            (command_regs_status),
      .regs_command_key               (key_banks_t'(key)),
      .regs_command_key_flush         (key_flush),
      .command_regs_key_claim         (key_claim),
      .bloom_command_family           (bloom_family),
      .bloom_command_holds            (bloom_holds),
      .command_axi_valid              (command_axi_valid),
      .command_axi_addr               (command_axi_addr),
      .command_axi_len                (command_axi_len),
      .axi_command_ready              (axi_command_ready),
      .axi_command_valid              (axi_command_valid),
      .axi_command_data               (axi_command_data),
      .axi_command_last               (axi_command_last),
      .axi_command_error              (axi_command_error),
      .command_bloom_write_valid      (bloom_valid),
      .command_bloom_write            (command_bloom_write),
      .bloom_command_write_ready      (bloom_ready),
      .bloom_command_set_done         (bloom_set_done),
      .bloom_command_set_failed       (bloom_set_failed),
      .command_tracker_valid          (tracker_valid),
      .command_tracker_request        (command_tracker_request),
      .tracker_command_ready          (tracker_ready),
      .tracker_command_read_valid     (tracker_read_valid),
      .tracker_command_read_data      (bucket_row_t'(tracker_read_data)),
      .command_cache_invalidate_valid (invalidate_valid),
      .command_cache_invalidate_record(invalidate_record),
      .cache_command_invalidate_ready (invalidate_ready),
      .cache_command_invalidate_done  (invalidate_done),
      .command_ingress_generation     (ingress_generation),
      .command_ingress_map            (command_ingress_map),
      .ingress_command_map_active     (filter_map_t'(map_active)),
      .command_counts                 (command_counts),
      .command_causes                 (command_causes)
  );

  assign status_state         = command_regs_status.state;
  assign status_error         = command_regs_status.error;
  assign status_consumer      = command_regs_status.ring_consumer;
  assign status_gen           = command_regs_status.current_gen;
  assign status_map           = command_regs_status.map;
  assign bloom_op             = command_bloom_write.op;
  assign bloom_filter         = command_bloom_write.filter;
  assign bloom_write_family   = command_bloom_write.family;
  assign bloom_index          = command_bloom_write.index;
  assign tracker_write        = command_tracker_request.write;
  assign tracker_row          = command_tracker_request.row;
  assign tracker_data         = command_tracker_request.data;
  assign ingress_map          = command_ingress_map;
  assign counts               = command_counts;
  assign causes               = command_causes;
  assign build_buckets        = 32'(BUCKETS);
  assign build_extension_rows = 32'(EXTENSION_ROWS);

endmodule
