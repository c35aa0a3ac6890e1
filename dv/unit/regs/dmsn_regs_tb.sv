// ============================================================================
// dmsn_regs_tb.sv : register file with flat testbench ports
// ============================================================================

module dmsn_regs_tb
  import dmsn_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [          AXIL_ADDR_BITS-1:0] s_axil_awaddr,
    input  logic [                         2:0] s_axil_awprot,
    input  logic                                s_axil_awvalid,
    output logic                                s_axil_awready,
    input  logic [          AXIL_DATA_BITS-1:0] s_axil_wdata,
    input  logic [                         3:0] s_axil_wstrb,
    input  logic                                s_axil_wvalid,
    output logic                                s_axil_wready,
    output logic [                         1:0] s_axil_bresp,
    output logic                                s_axil_bvalid,
    input  logic                                s_axil_bready,
    input  logic [          AXIL_ADDR_BITS-1:0] s_axil_araddr,
    input  logic [                         2:0] s_axil_arprot,
    input  logic                                s_axil_arvalid,
    output logic                                s_axil_arready,
    output logic [          AXIL_DATA_BITS-1:0] s_axil_rdata,
    output logic [                         1:0] s_axil_rresp,
    output logic                                s_axil_rvalid,
    input  logic                                s_axil_rready,
    input  logic                                init_done,
    output logic                                scan_enable,
    output logic                                first_match_mode,
    output logic                                engine_enable,
    output logic [           AXI_ADDR_BITS-1:0] table_base,
    output logic [           AXI_ADDR_BITS-1:0] table_base1,
    output logic [           AXI_ADDR_BITS-1:0] ring_base,
    output logic [                         4:0] ring_size_log2,
    output logic [                        15:0] ring_producer,
    output logic [                         7:0] chain_limit,
    output logic [                GEN_BITS-1:0] drain_gen,
    output logic                                reassembly_enable,
    output logic [                SEQ_BITS-1:0] hold_window,
    output logic [                        31:0] hold_limit,
    output logic                                scrub_enable,
    output logic [                  GROUPS-1:0] police_enable,
    output logic [ GROUPS*POLICE_RATE_BITS-1:0] police_rate,
    output logic [GROUPS*POLICE_BURST_BITS-1:0] police_burst,
    output logic                                restart,
    input  logic [                         1:0] status_state,
    input  logic [                         3:0] status_error,
    input  logic [                        15:0] status_consumer,
    input  logic [                GEN_BITS-1:0] status_gen,
    input  logic [     CLASSES*FILTER_BITS-1:0] status_map,
    input  logic [                GEN_BITS-1:0] oldest_gen,
    input  logic [            HELD_LINE_BITS:0] held_lines,
    input  logic [           DESCRIPTOR_BITS:0] held_descriptors,
    input  logic [                 HOLE_BITS:0] hole_entries,
    input  logic [COUNTERS*COUNT_STEP_BITS-1:0] counts,
    input  logic [                  CAUSES-1:0] causes,
    input  logic [   $bits(parity_event_t)-1:0] bloom_parity_event,
    input  logic [   $bits(parity_event_t)-1:0] cache_parity_event,
    input  logic [  $bits(cache_retired_t)-1:0] cache_retired,
    output logic                                irq,
    output logic [   FAMILIES*DISTANCES*64-1:0] key,
    output logic                                key_flush,
    input  logic [                FAMILIES-1:0] key_claim,
    input  logic [                 FILTERS-1:0] family,
    input  logic [                 FILTERS-1:0] holds
);

  config_t            regs_config;
  engine_status_t     command_regs_status;
  key_banks_t         regs_key;
  reassembly_status_t reassembly_regs_status;

  assign command_regs_status = '{
          state: engine_state_e'(status_state),
          error: command_error_e'(status_error),
          ring_consumer: status_consumer,
          current_gen: status_gen,
          map: filter_map_t'(status_map)
      };

  assign reassembly_regs_status = '{
          lines: held_lines,
          descriptors: held_descriptors,
          entries: hole_entries
      };

  dmsn_regs u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_axil_awaddr          (s_axil_awaddr),
      .s_axil_awprot          (s_axil_awprot),
      .s_axil_awvalid         (s_axil_awvalid),
      .s_axil_awready         (s_axil_awready),
      .s_axil_wdata           (s_axil_wdata),
      .s_axil_wstrb           (s_axil_wstrb),
      .s_axil_wvalid          (s_axil_wvalid),
      .s_axil_wready          (s_axil_wready),
      .s_axil_bresp           (s_axil_bresp),
      .s_axil_bvalid          (s_axil_bvalid),
      .s_axil_bready          (s_axil_bready),
      .s_axil_araddr          (s_axil_araddr),
      .s_axil_arprot          (s_axil_arprot),
      .s_axil_arvalid         (s_axil_arvalid),
      .s_axil_arready         (s_axil_arready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp),
      .s_axil_rvalid          (s_axil_rvalid),
      .s_axil_rready          (s_axil_rready),
      .init_done              (init_done),
      .regs_config            (regs_config),
      .regs_command_restart   (restart),
      .command_regs_status    (command_regs_status),
      .regs_key               (regs_key),
      .regs_command_key_flush (key_flush),
      .command_regs_key_claim (key_claim),
      .bloom_regs_family      (family),
      .bloom_regs_holds       (holds),
      .release_regs_oldest_gen(oldest_gen),
      .reassembly_regs_status (reassembly_regs_status),
      .counts                 (counter_steps_t'(counts)),
      .causes                 (causes_t'(causes)),
      .bloom_regs_parity_event(parity_event_t'(bloom_parity_event)),
      .cache_regs_parity_event(parity_event_t'(cache_parity_event)),
      .cache_regs_retired     (cache_retired_t'(cache_retired)),
      .irq                    (irq)
  );

  assign scan_enable       = regs_config.scan_enable;
  assign first_match_mode  = regs_config.first_match_mode;
  assign engine_enable     = regs_config.engine_enable;
  assign table_base        = regs_config.table_base;
  assign table_base1       = regs_config.table_base1;
  assign ring_base         = regs_config.ring_base;
  assign ring_size_log2    = regs_config.ring_size_log2;
  assign ring_producer     = regs_config.ring_producer;
  assign chain_limit       = regs_config.chain_limit;
  assign drain_gen         = regs_config.drain_gen;
  assign reassembly_enable = regs_config.reassembly_enable;
  assign hold_window       = regs_config.hold_window;
  assign hold_limit        = regs_config.hold_limit;
  assign scrub_enable      = regs_config.scrub_enable;
  assign police_enable     = regs_config.police_enable;
  assign police_rate       = regs_config.police_rate;
  assign police_burst      = regs_config.police_burst;
  assign key               = regs_key;

endmodule
