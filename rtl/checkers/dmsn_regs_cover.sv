// ============================================================================
// dmsn_regs_cover.sv : register file response and control cover points
// ============================================================================

module dmsn_regs_cover
  import dmsn_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic    [               1:0] s_axil_bresp,
    input logic                         s_axil_bvalid,
    input logic    [               1:0] s_axil_rresp,
    input logic                         s_axil_rvalid,
    input logic                         write_fire,
    input logic    [AXIL_ADDR_BITS-1:0] write_address_q,
    input logic    [AXIL_DATA_BITS-1:0] write_data_q,
    input logic    [               3:0] write_strobe_q,
    input config_t                      regs_config,
    input logic                         bloom_event,
    input logic                         cache_event,
    input logic                         log_valid,
    input logic                         log_clear
);

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [AXIL_ADDR_BITS-1:0] CTRL = 12'h008;
  localparam int CTRL_REASSEMBLY = 4;
  localparam int CTRL_SCRUB_ENABLE = 5;

  write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && (s_axil_bresp == RESP_SLVERR));

  read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && (s_axil_rresp == RESP_SLVERR));

  // Reassembly enable cleared while set
  reassembly_turned_off :
  cover property (@(posedge clk) disable iff (!rst_n)
    write_fire && (write_address_q == CTRL) && write_strobe_q[0]
    && !write_data_q[CTRL_REASSEMBLY] && regs_config.reassembly_enable);

  // Parity log
  parity_log_overflow :
  cover property (@(posedge clk) disable iff (!rst_n)
    log_valid && !log_clear
    && (bloom_event || cache_event));

  parity_events_tie :
  cover property (@(posedge clk) disable iff (!rst_n) bloom_event && cache_event);

  parity_clear_meets_event :
  cover property (@(posedge clk) disable iff (!rst_n)
    log_valid && log_clear
    && (bloom_event || cache_event));

  scrub_turned_off :
  cover property (@(posedge clk) disable iff (!rst_n)
    write_fire && (write_address_q == CTRL) && write_strobe_q[0]
    && !write_data_q[CTRL_SCRUB_ENABLE] && regs_config.scrub_enable);

endmodule

bind dmsn_regs dmsn_regs_cover u_regs_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_rresp   (s_axil_rresp),
    .s_axil_rvalid  (s_axil_rvalid),
    .write_fire     (write_fire),
    .write_address_q(write_address_q),
    .write_data_q   (write_data_q),
    .write_strobe_q (write_strobe_q),
    .regs_config    (regs_config),
    .bloom_event    (bloom_regs_parity_event.valid),
    .cache_event    (cache_regs_parity_event.valid),
    .log_valid      (parity_log_q.valid),
    .log_clear      (parity_log_clear)
);
