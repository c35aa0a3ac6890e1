// ============================================================================
// dmsn_axi_read_checker.sv : AXI read master assertions
// ============================================================================

module dmsn_axi_read_checker
  import dmsn_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        cache_axi_valid,
    input logic                        axi_cache_ready,
    input logic    [    FILL_BITS-1:0] cache_axi_id,
    input record_t                     cache_axi_record,
    input logic                        command_axi_valid,
    input logic                        axi_command_ready,
    input logic    [AXI_ADDR_BITS-1:0] command_axi_addr,
    input logic    [              7:0] command_axi_len,
    input logic    [  AXI_ID_BITS-1:0] m_axi_arid,
    input logic    [AXI_ADDR_BITS-1:0] m_axi_araddr,
    input logic    [              7:0] m_axi_arlen,
    input logic    [              2:0] m_axi_arsize,
    input logic    [              1:0] m_axi_arburst,
    input logic    [              3:0] m_axi_arcache,
    input logic    [              2:0] m_axi_arprot,
    input logic                        m_axi_arvalid,
    input logic                        m_axi_arready,
    input logic    [  AXI_ID_BITS-1:0] m_axi_rid,
    input logic                        m_axi_rlast,
    input logic                        m_axi_rvalid,
    input logic                        m_axi_rready,
    input logic    [              1:0] m_axi_rresp
);

  localparam int IDS = 1 << AXI_ID_BITS;
  localparam int BURST_QUEUE = 8;
  localparam int QUEUE_BITS = $clog2(BURST_QUEUE);
  localparam logic [AXI_ID_BITS-1:0] RING_ARID = AXI_ID_BITS'(RING_ID);
  localparam logic [AXI_ID_BITS-1:0] FILL_IDS = AXI_ID_BITS'(FILLS);
  localparam logic [7:0] FILL_LEN = 8'(RECORD_BEATS - 1);
  localparam logic [QUEUE_BITS:0] QUEUE_FULL = (QUEUE_BITS + 1)'(BURST_QUEUE);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  dmsn_handshake_checker #(
      .WIDTH(AXI_ID_BITS + AXI_ADDR_BITS + 8 + 3 + 2 + 4 + 3)
  ) u_ar_checker (
      .clk(clk),
      .rst_n(rst_n),
      .valid(m_axi_arvalid),
      .ready(m_axi_arready),
      .payload({
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arcache,
        m_axi_arprot
      })
  );

  dmsn_handshake_checker #(
      .WIDTH(FILL_BITS + RECORD_BITS)
  ) u_fill_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cache_axi_valid),
      .ready  (axi_cache_ready),
      .payload({cache_axi_id, cache_axi_record})
  );

  dmsn_handshake_checker #(
      .WIDTH(AXI_ADDR_BITS + 8)
  ) u_command_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (command_axi_valid),
      .ready  (axi_command_ready),
      .payload({command_axi_addr, command_axi_len})
  );

  ar_fixed_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01
                      && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000);

  fill_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && m_axi_arid != RING_ARID |-> m_axi_arlen == FILL_LEN);

  fill_id_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && m_axi_arid != RING_ARID |-> m_axi_arid < FILL_IDS);

  rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_rready);

  // ==========================================================================
  // Outstanding bursts per ID
  // ==========================================================================

  // Each ID keeps the lengths of its outstanding bursts in order, because
  // AXI returns the bursts of one ID in request order.
  logic [IDS-1:0][BURST_QUEUE-1:0][7:0] length_q;
  logic [IDS-1:0][ QUEUE_BITS-1:0]      head_q;
  logic [IDS-1:0][ QUEUE_BITS-1:0]      tail_q;
  logic [IDS-1:0][   QUEUE_BITS:0]      count_q;
  logic [IDS-1:0][            7:0]      beats_q;
  logic                                 ar_take;
  logic                                 r_take;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_take  = m_axi_rvalid && m_axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      beats_q <= '0;
    end else begin
      if (ar_take) begin
        length_q[m_axi_arid][tail_q[m_axi_arid]] <= m_axi_arlen;
        tail_q[m_axi_arid] <= tail_q[m_axi_arid] + 1'b1;
      end
      if (r_take) begin
        if (m_axi_rlast) begin
          beats_q[m_axi_rid] <= '0;
          head_q[m_axi_rid]  <= head_q[m_axi_rid] + 1'b1;
        end else begin
          beats_q[m_axi_rid] <= beats_q[m_axi_rid] + 1'b1;
        end
      end
      for (int id = 0; id < IDS; id++) begin
        count_q[id] <= count_q[id]
                     + (QUEUE_BITS + 1)'(ar_take && int'(m_axi_arid) == id)
                     - (QUEUE_BITS + 1)'(r_take && m_axi_rlast && int'(m_axi_rid) == id);
      end
    end
  end

  queue_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_take |-> count_q[m_axi_arid] < QUEUE_FULL);

  r_id_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) r_take |-> count_q[m_axi_rid] != '0);

  rlast_matches_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_take && count_q[m_axi_rid] != '0
    |-> m_axi_rlast == (beats_q[m_axi_rid] == length_q[m_axi_rid][head_q[m_axi_rid]]));

  // ==========================================================================
  // Cover points
  // ==========================================================================

  localparam logic [AXI_ID_BITS-1:0] RING_READ_ID = AXI_ID_BITS'(RING_ID);

  fill_read_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    r_take && (m_axi_rresp != 2'b00) && (m_axi_rid != RING_READ_ID));

  ring_read_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    r_take && (m_axi_rresp != 2'b00) && (m_axi_rid == RING_READ_ID));

endmodule

bind dmsn_axi_read dmsn_axi_read_checker u_axi_read_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .cache_axi_valid  (cache_axi_valid),
    .axi_cache_ready  (axi_cache_ready),
    .cache_axi_id     (cache_axi_id),
    .cache_axi_record (cache_axi_record),
    .command_axi_valid(command_axi_valid),
    .axi_command_ready(axi_command_ready),
    .command_axi_addr (command_axi_addr),
    .command_axi_len  (command_axi_len),
    .m_axi_arid       (m_axi_arid),
    .m_axi_araddr     (m_axi_araddr),
    .m_axi_arlen      (m_axi_arlen),
    .m_axi_arsize     (m_axi_arsize),
    .m_axi_arburst    (m_axi_arburst),
    .m_axi_arcache    (m_axi_arcache),
    .m_axi_arprot     (m_axi_arprot),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready),
    .m_axi_rid        (m_axi_rid),
    .m_axi_rlast      (m_axi_rlast),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .m_axi_rresp      (m_axi_rresp)
);
