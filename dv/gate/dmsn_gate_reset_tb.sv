// ============================================================================
// dmsn_gate_reset_tb.sv : control outputs known after reset from X
// ============================================================================

module dmsn_gate_reset_tb;
  import dmsn_pkg::*;

  localparam time CLOCK_PERIOD = 2.5ns;
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 200;

  logic                      clk = 1'b0;
  logic                      rst_n;

  // Every input is held at zero, so nothing but reset moves the block
  logic [     BEAT_BITS-1:0] m_axis_tdata;
  logic [    BEAT_BYTES-1:0] m_axis_tkeep;
  logic                      m_axis_tlast;
  logic [TUSER_OUT_BITS-1:0] m_axis_tuser;
  logic                      m_axis_tvalid;
  logic                      s_axis_tready;
  logic [   AXI_ID_BITS-1:0] m_axi_arid;
  logic [ AXI_ADDR_BITS-1:0] m_axi_araddr;
  logic [               7:0] m_axi_arlen;
  logic [               2:0] m_axi_arsize;
  logic [               1:0] m_axi_arburst;
  logic [               3:0] m_axi_arcache;
  logic [               2:0] m_axi_arprot;
  logic                      m_axi_arvalid;
  logic                      m_axi_rready;
  logic [  AXI1_ID_BITS-1:0] m_axi1_arid;
  logic [ AXI_ADDR_BITS-1:0] m_axi1_araddr;
  logic [               7:0] m_axi1_arlen;
  logic [               2:0] m_axi1_arsize;
  logic [               1:0] m_axi1_arburst;
  logic [               3:0] m_axi1_arcache;
  logic [               2:0] m_axi1_arprot;
  logic                      m_axi1_arvalid;
  logic                      m_axi1_rready;
  logic                      s_axil_awready;
  logic                      s_axil_wready;
  logic [               1:0] s_axil_bresp;
  logic                      s_axil_bvalid;
  logic                      s_axil_arready;
  logic [AXIL_DATA_BITS-1:0] s_axil_rdata;
  logic [               1:0] s_axil_rresp;
  logic                      s_axil_rvalid;
  logic                      irq;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  dmsn_top_layout u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tdata  ('0),
      .s_axis_tkeep  ('0),
      .s_axis_tlast  (1'b0),
      .s_axis_tuser  ('0),
      .s_axis_tvalid (1'b0),
      .s_axis_tready (s_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (1'b0),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (1'b0),
      .m_axi_rid     ('0),
      .m_axi_rdata   ('0),
      .m_axi_rresp   ('0),
      .m_axi_rlast   (1'b0),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (m_axi_rready),
      .m_axi1_arid   (m_axi1_arid),
      .m_axi1_araddr (m_axi1_araddr),
      .m_axi1_arlen  (m_axi1_arlen),
      .m_axi1_arsize (m_axi1_arsize),
      .m_axi1_arburst(m_axi1_arburst),
      .m_axi1_arcache(m_axi1_arcache),
      .m_axi1_arprot (m_axi1_arprot),
      .m_axi1_arvalid(m_axi1_arvalid),
      .m_axi1_arready(1'b0),
      .m_axi1_rid    ('0),
      .m_axi1_rdata  ('0),
      .m_axi1_rresp  ('0),
      .m_axi1_rlast  (1'b0),
      .m_axi1_rvalid (1'b0),
      .m_axi1_rready (m_axi1_rready),
      .s_axil_awaddr ('0),
      .s_axil_awprot ('0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  ('0),
      .s_axil_wstrb  ('0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b0),
      .s_axil_araddr ('0),
      .s_axil_arprot ('0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b0),
      .irq           (irq)
  );

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------
  logic [11:0] controls;
  assign controls = {
    s_axis_tready,
    m_axis_tvalid,
    m_axi_arvalid,
    m_axi_rready,
    m_axi1_arvalid,
    m_axi1_rready,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq
  };

  localparam string CONTROL_NAMES[12] = '{
      "s_axis_tready",
      "m_axis_tvalid",
      "m_axi_arvalid",
      "m_axi_rready",
      "m_axi1_arvalid",
      "m_axi1_rready",
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_arready",
      "s_axil_rvalid",
      "irq"
  };

  int unknown_cycles;

  // --------------------------------------------------------------------------
  // Reset from the unknown start and the check after release
  // --------------------------------------------------------------------------
  initial begin
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #(CLOCK_PERIOD / 4) rst_n = 1'b1;

    unknown_cycles = 0;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #(CLOCK_PERIOD / 4);
      if ($isunknown(controls)) begin
        unknown_cycles++;
        for (int index = 0; index < 12; index++) begin
          if ($isunknown(controls[11-index]) && unknown_cycles <= 4) begin
            $error("cycle %0d after reset: %s is %b", cycle, CONTROL_NAMES[index],
                   controls[11-index]);
          end
        end
      end
    end

    if (unknown_cycles == 0) begin
      $display("PASS: every control output known in the %0d cycles after reset", CHECK_CYCLES);
    end else begin
      $error("FAIL: control outputs unknown in %0d of %0d cycles after reset", unknown_cycles,
             CHECK_CYCLES);
    end
    $finish;
  end

endmodule
