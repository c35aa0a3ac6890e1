// ============================================================================
// dmsn_regs_checker.sv : register file assertions
// ============================================================================

module dmsn_regs_checker
  import dmsn_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic    [AXIL_ADDR_BITS-1:0] s_axil_awaddr,
    input logic                         s_axil_awvalid,
    input logic                         s_axil_awready,
    input logic    [AXIL_DATA_BITS-1:0] s_axil_wdata,
    input logic    [               3:0] s_axil_wstrb,
    input logic                         s_axil_wvalid,
    input logic                         s_axil_wready,
    input logic    [               1:0] s_axil_bresp,
    input logic                         s_axil_bvalid,
    input logic                         s_axil_bready,
    input logic    [AXIL_ADDR_BITS-1:0] s_axil_araddr,
    input logic                         s_axil_arvalid,
    input logic                         s_axil_arready,
    input logic    [AXIL_DATA_BITS-1:0] s_axil_rdata,
    input logic    [               1:0] s_axil_rresp,
    input logic                         s_axil_rvalid,
    input logic                         s_axil_rready,
    input causes_t                      causes_q,
    input causes_t                      int_status_q,
    input causes_t                      int_enable_q,
    input logic                         irq
);

  // Handshakes, both directions
  dmsn_handshake_checker #(
      .WIDTH(AXIL_ADDR_BITS)
  ) u_write_address (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axil_awvalid),
      .ready  (s_axil_awready),
      .payload(s_axil_awaddr)
  );

  dmsn_handshake_checker #(
      .WIDTH(AXIL_DATA_BITS + 4)
  ) u_write_data (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axil_wvalid),
      .ready  (s_axil_wready),
      .payload({s_axil_wdata, s_axil_wstrb})
  );

  dmsn_handshake_checker #(
      .WIDTH(2)
  ) u_write_response (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axil_bvalid),
      .ready  (s_axil_bready),
      .payload(s_axil_bresp)
  );

  dmsn_handshake_checker #(
      .WIDTH(AXIL_ADDR_BITS)
  ) u_read_address (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axil_arvalid),
      .ready  (s_axil_arready),
      .payload(s_axil_araddr)
  );

  dmsn_handshake_checker #(
      .WIDTH(AXIL_DATA_BITS + 2)
  ) u_read_data (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axil_rvalid),
      .ready  (s_axil_rready),
      .payload({s_axil_rdata, s_axil_rresp})
  );

  // Ready outputs are low in reset, from the first edge that saw it
  quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid
               && !s_axil_rvalid);

  // A cause always lands in INT_STATUS
  cause_sets_status :
  assert property (@(posedge clk) disable iff (!rst_n) causes_q != '0 |=> (int_status_q & $past(
      causes_q
  )) == $past(
      causes_q
  ));

  irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(
      |(int_status_q & int_enable_q)
  ));

endmodule

bind dmsn_regs dmsn_regs_checker u_regs_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .causes_q      (causes_q),
    .int_status_q  (int_status_q),
    .int_enable_q  (int_enable_q),
    .irq           (irq)
);

// ============================================================================
// Cover points
// ============================================================================

// The cover points keep a module of their own beside the assertions, so that
// either can gain ports without touching the other
// verilator lint_off DECLFILENAME
module dmsn_regs_cover
  import dmsn_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input causes_t       causes_q,
    input logic          drain_reached,
    input logic          irq,
    input logic    [1:0] s_axil_bresp,
    input logic          s_axil_bvalid,
    input logic    [1:0] s_axil_rresp,
    input logic          s_axil_rvalid
);

  localparam logic [1:0] RESP_SLVERR = 2'b10;

  cause_scan_error :
  cover property (@(posedge clk) disable iff (!rst_n) causes_q[CAUSE_SCAN_ERROR]);

  cause_descriptor_failed :
  cover property (@(posedge clk) disable iff (!rst_n) causes_q[CAUSE_DESCRIPTOR_FAILED]);

  cause_drain_reached :
  cover property (@(posedge clk) disable iff (!rst_n) drain_reached);

  cause_protocol_fault :
  cover property (@(posedge clk) disable iff (!rst_n) causes_q[CAUSE_PROTOCOL_FAULT]);

  cause_dram_error :
  cover property (@(posedge clk) disable iff (!rst_n) causes_q[CAUSE_DRAM_ERROR]);

  irq_raised :
  cover property (@(posedge clk) disable iff (!rst_n) irq);

  write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && (s_axil_bresp == RESP_SLVERR));

  read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && (s_axil_rresp == RESP_SLVERR));

endmodule
// verilator lint_on DECLFILENAME

bind dmsn_regs dmsn_regs_cover u_regs_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .causes_q     (causes_q),
    .drain_reached(drain_reached_q),
    .irq          (irq),
    .s_axil_bresp (s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_rresp (s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid)
);
