// ============================================================================
// dmsn_top_small.sv : small build of the scanner
// ============================================================================

module dmsn_top_small
  import dmsn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Payload in
    input  logic [    BEAT_BITS-1:0] s_axis_tdata,
    input  logic [   BEAT_BYTES-1:0] s_axis_tkeep,
    input  logic                     s_axis_tlast,
    input  logic [TUSER_IN_BITS-1:0] s_axis_tuser,
    input  logic                     s_axis_tvalid,
    output logic                     s_axis_tready,

    // Payload and reports out
    output logic [     BEAT_BITS-1:0] m_axis_tdata,
    output logic [    BEAT_BYTES-1:0] m_axis_tkeep,
    output logic                      m_axis_tlast,
    output logic [TUSER_OUT_BITS-1:0] m_axis_tuser,
    output logic                      m_axis_tvalid,
    input  logic                      m_axis_tready,

    // Signature table and command ring reads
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

    // Registers
    input  logic [AXIL_ADDR_BITS-1:0] s_axil_awaddr,
    input  logic [               2:0] s_axil_awprot,
    input  logic                      s_axil_awvalid,
    output logic                      s_axil_awready,
    input  logic [AXIL_DATA_BITS-1:0] s_axil_wdata,
    input  logic [               3:0] s_axil_wstrb,
    input  logic                      s_axil_wvalid,
    output logic                      s_axil_wready,
    output logic [               1:0] s_axil_bresp,
    output logic                      s_axil_bvalid,
    input  logic                      s_axil_bready,
    input  logic [AXIL_ADDR_BITS-1:0] s_axil_araddr,
    input  logic [               2:0] s_axil_arprot,
    input  logic                      s_axil_arvalid,
    output logic                      s_axil_arready,
    output logic [AXIL_DATA_BITS-1:0] s_axil_rdata,
    output logic [               1:0] s_axil_rresp,
    output logic                      s_axil_rvalid,
    input  logic                      s_axil_rready,

    output logic irq
);

  if (BUILD_NAME != "small") begin : g_build_check
    $error("dmsn_top_small needs DMSN_BUILD_SMALL");
  end

  // The small build has one DRAM channel, so the second port is tied off
  wire [ AXI1_ID_BITS-1:0] channel1_arid_unused;
  wire [AXI_ADDR_BITS-1:0] channel1_araddr_unused;
  wire [              7:0] channel1_arlen_unused;
  wire [              2:0] channel1_arsize_unused;
  wire [              1:0] channel1_arburst_unused;
  wire [              3:0] channel1_arcache_unused;
  wire [              2:0] channel1_arprot_unused;
  wire                     channel1_arvalid_unused;
  wire                     channel1_rready_unused;

  dmsn_top u_top (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi1_arid   (channel1_arid_unused),
      .m_axi1_araddr (channel1_araddr_unused),
      .m_axi1_arlen  (channel1_arlen_unused),
      .m_axi1_arsize (channel1_arsize_unused),
      .m_axi1_arburst(channel1_arburst_unused),
      .m_axi1_arcache(channel1_arcache_unused),
      .m_axi1_arprot (channel1_arprot_unused),
      .m_axi1_arvalid(channel1_arvalid_unused),
      .m_axi1_arready(1'b0),
      .m_axi1_rid    ('0),
      .m_axi1_rdata  ('0),
      .m_axi1_rresp  ('0),
      .m_axi1_rlast  (1'b0),
      .m_axi1_rvalid (1'b0),
      .m_axi1_rready (channel1_rready_unused),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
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
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq)
  );

endmodule
