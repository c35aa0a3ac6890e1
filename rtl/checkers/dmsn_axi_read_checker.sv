// ============================================================================
// dmsn_axi_read_checker.sv : AXI read master assertions
// ============================================================================

module dmsn_axi_read_checker
  import dmsn_pkg::*;
#(
    parameter int CHANNEL = 0,
    parameter int ID_BITS = AXI_ID_BITS
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic     [AXI_ADDR_BITS-1:0] regs_axi_table_base,
    input logic                         cache_axi_valid,
    input logic                         axi_cache_ready,
    input fill_id_t                     cache_axi_id,
    input record_t                      cache_axi_record,
    input logic                         axi_cache_valid,
    input fill_id_t                     axi_cache_id,
    input logic                         command_axi_valid,
    input logic                         axi_command_ready,
    input logic                         axi_command_valid,
    input logic     [AXI_ADDR_BITS-1:0] command_axi_addr,
    input logic     [              7:0] command_axi_len,
    input logic                         fill_valid_q,
    input logic                         grant_fill,
    input logic                         grant_command,
    input logic     [      ID_BITS-1:0] m_axi_arid,
    input logic     [AXI_ADDR_BITS-1:0] m_axi_araddr,
    input logic     [              7:0] m_axi_arlen,
    input logic     [              2:0] m_axi_arsize,
    input logic     [              1:0] m_axi_arburst,
    input logic     [              3:0] m_axi_arcache,
    input logic     [              2:0] m_axi_arprot,
    input logic                         m_axi_arvalid,
    input logic                         m_axi_arready,
    input logic     [      ID_BITS-1:0] m_axi_rid,
    input logic                         m_axi_rlast,
    input logic                         m_axi_rvalid,
    input logic                         m_axi_rready,
    input logic     [              1:0] m_axi_rresp
);

  localparam bit RING_READS = (CHANNEL == 0);
  localparam int IDS = 1 << ID_BITS;
  localparam int BURST_QUEUE = 8;
  localparam int QUEUE_BITS = $clog2(BURST_QUEUE);
  localparam int RECORD_SHIFT = $clog2(RECORD_BYTES);
  localparam logic [ID_BITS-1:0] RING_ARID = '1;
  localparam logic [ID_BITS:0] FILL_IDS = (ID_BITS + 1)'(FILLS);
  localparam logic [7:0] FILL_LEN = 8'(RECORD_BEATS - 1);
  localparam logic [QUEUE_BITS:0] QUEUE_FULL = (QUEUE_BITS + 1)'(BURST_QUEUE);

  logic ar_take;
  logic r_take;
  logic ar_ring;
  logic r_ring;
  logic fill_take;

  assign ar_take   = m_axi_arvalid && m_axi_arready;
  assign r_take    = m_axi_rvalid && m_axi_rready;
  assign ar_ring   = RING_READS && (m_axi_arid == RING_ARID);
  assign r_ring    = RING_READS && (m_axi_rid == RING_ARID);
  assign fill_take = cache_axi_valid && axi_cache_ready;

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  dmsn_handshake_checker #(
      .WIDTH(ID_BITS + AXI_ADDR_BITS + 8 + 3 + 2 + 4 + 3)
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
    m_axi_arvalid && !ar_ring |-> m_axi_arlen == FILL_LEN);

  // Fill IDs lie below FILLS, and only channel 0 carries the ring ID
  ar_id_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> ar_ring || {1'b0, m_axi_arid} < FILL_IDS);

  r_id_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_take |-> r_ring || {1'b0, m_axi_rid} < FILL_IDS);

  rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_rready);

  // In two-channel builds each channel is handed the records of its parity
  if (CHANNELS > 1) begin : g_interleave
    fill_record_on_channel :
    assert property (@(posedge clk) disable iff (!rst_n)
      cache_axi_valid |-> int'(cache_axi_record[0]) == CHANNEL);
  end

  // ==========================================================================
  // Fill addresses
  // ==========================================================================

  // The address of each fill is computed whole at its take, from the base of
  // that cycle, and compared with the AR that carries its ID
  logic [        FILLS-1:0][AXI_ADDR_BITS-1:0] fill_address_q;
  logic [AXI_ADDR_BITS-1:0]                    take_address;

  always_comb begin
    if (CHANNELS > 1) begin
      take_address = regs_axi_table_base + (AXI_ADDR_BITS'(cache_axi_record >> 1) << RECORD_SHIFT);
    end else begin
      take_address = regs_axi_table_base + (AXI_ADDR_BITS'(cache_axi_record) << RECORD_SHIFT);
    end
  end

  always_ff @(posedge clk) begin
    if (fill_take) begin
      fill_address_q[cache_axi_id] <= take_address;
    end
  end

  fill_address_from_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !ar_ring |-> m_axi_araddr == fill_address_q[FILL_BITS'(m_axi_arid)]);

  // ==========================================================================
  // Round robin
  // ==========================================================================

  // While both requesters wait, neither is passed over twice. A fill waits in
  // the address stage (fill_valid_q) and a ring read at its input.
  logic fill_passed_q;
  logic ring_passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_passed_q <= 1'b0;
      ring_passed_q <= 1'b0;
    end else begin
      if (!fill_valid_q || grant_fill) begin
        fill_passed_q <= 1'b0;
      end else if (grant_command) begin
        fill_passed_q <= 1'b1;
      end
      if (!command_axi_valid || grant_command) begin
        ring_passed_q <= 1'b0;
      end else if (grant_fill) begin
        ring_passed_q <= 1'b1;
      end
    end
  end

  fill_waits_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_valid_q && fill_passed_q |-> !grant_command);

  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_fill && grant_command));

  // ==========================================================================
  // Ring path, channel 0 only
  // ==========================================================================

  if (RING_READS) begin : g_ring
    ring_waits_one_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
      command_axi_valid && ring_passed_q |-> !grant_fill);

    ring_passed_over :
    cover property (@(posedge clk) disable iff (!rst_n) command_axi_valid && ring_passed_q);
  end else begin : g_no_ring
    no_ring_grant :
    assert property (@(posedge clk) disable iff (!rst_n) !axi_command_ready && !grant_command);

    no_ring_beat :
    assert property (@(posedge clk) disable iff (!rst_n) !axi_command_valid);
  end

  // ==========================================================================
  // Outstanding bursts per ID
  // ==========================================================================

  // Each ID keeps the lengths of its outstanding bursts in order, because
  // AXI returns the bursts of one ID in request order
  logic [IDS-1:0][BURST_QUEUE-1:0][7:0] length_q;
  logic [IDS-1:0][ QUEUE_BITS-1:0]      head_q;
  logic [IDS-1:0][ QUEUE_BITS-1:0]      tail_q;
  logic [IDS-1:0][   QUEUE_BITS:0]      count_q;
  logic [IDS-1:0][            7:0]      beats_q;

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

  // A fill ID is reused only after the last beat of its burst
  fill_id_not_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_take && !ar_ring |-> count_q[m_axi_arid] == '0);

  r_id_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) r_take |-> count_q[m_axi_rid] != '0);

  rlast_matches_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_take && count_q[m_axi_rid] != '0
    |-> m_axi_rlast == (beats_q[m_axi_rid] == length_q[m_axi_rid][head_q[m_axi_rid]]));

  // Beats reach the cache under the ID they came with
  fill_beat_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_take && !r_ring |=> axi_cache_valid && axi_cache_id == $past(
      FILL_BITS'(m_axi_rid)
  ));

  // ==========================================================================
  // Cover points
  // ==========================================================================

  fill_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) r_take && (m_axi_rresp != 2'b00) && !r_ring);

  ring_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) r_take && (m_axi_rresp != 2'b00) && r_ring);

  fill_passed_over :
  cover property (@(posedge clk) disable iff (!rst_n) fill_valid_q && fill_passed_q);

  base_write_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) fill_valid_q && !grant_fill && !$stable(
      regs_axi_table_base
  ));

endmodule

bind dmsn_axi_read dmsn_axi_read_checker #(
    .CHANNEL(CHANNEL),
    .ID_BITS(ID_BITS)
) u_axi_read_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_axi_table_base(regs_axi_table_base),
    .cache_axi_valid    (cache_axi_valid),
    .axi_cache_ready    (axi_cache_ready),
    .cache_axi_id       (cache_axi_id),
    .cache_axi_record   (cache_axi_record),
    .axi_cache_valid    (axi_cache_valid),
    .axi_cache_id       (axi_cache_id),
    .command_axi_valid  (command_axi_valid),
    .axi_command_ready  (axi_command_ready),
    .axi_command_valid  (axi_command_valid),
    .command_axi_addr   (command_axi_addr),
    .command_axi_len    (command_axi_len),
    .fill_valid_q       (fill_valid_q),
    .grant_fill         (grant_fill),
    .grant_command      (grant_command),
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
    .m_axi_rlast        (m_axi_rlast),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .m_axi_rresp        (m_axi_rresp)
);
