// ============================================================================
// dmsn_regs_checker.sv : register file port and read-back assertions
// ============================================================================

module dmsn_regs_checker
  import dmsn_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic           [AXIL_ADDR_BITS-1:0]               s_axil_awaddr,
    input logic                                              s_axil_awvalid,
    input logic                                              s_axil_awready,
    input logic           [AXIL_DATA_BITS-1:0]               s_axil_wdata,
    input logic           [               3:0]               s_axil_wstrb,
    input logic                                              s_axil_wvalid,
    input logic                                              s_axil_wready,
    input logic           [               1:0]               s_axil_bresp,
    input logic                                              s_axil_bvalid,
    input logic                                              s_axil_bready,
    input logic           [AXIL_ADDR_BITS-1:0]               s_axil_araddr,
    input logic                                              s_axil_arvalid,
    input logic                                              s_axil_arready,
    input logic           [AXIL_DATA_BITS-1:0]               s_axil_rdata,
    input logic           [               1:0]               s_axil_rresp,
    input logic                                              s_axil_rvalid,
    input logic                                              s_axil_rready,
    input bank_flags_t                                       command_regs_key_claim,
    input filter_flags_t                                     bloom_regs_family,
    input filter_flags_t                                     bloom_regs_holds,
    input logic                                              write_fire,
    input logic                                              write_key,
    input logic                                              write_key_bank,
    input logic           [AXIL_ADDR_BITS-1:0]               write_address_q,
    input logic           [AXIL_DATA_BITS-1:0]               write_data_q,
    input logic           [               3:0]               write_strobe_q,
    input logic                                              read_fire,
    input logic           [AXIL_ADDR_BITS-1:0]               read_address_q,
    input config_t                                           regs_config,
    input cache_retired_t                                    cache_regs_retired,
    input logic           [int'(COUNTERS)-1:0][GEN_BITS-1:0] counters_regs_snapshot
);

  localparam logic [1:0] RESP_SLVERR = 2'b10;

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

  // ==========================================================================
  // Refused key writes
  // ==========================================================================

  bank_flags_t bank_in_use;
  logic        key_write;
  logic        key_refused;

  assign key_write   = write_fire && write_key;
  assign key_refused = key_write && bank_in_use[write_key_bank];

  always_comb begin
    bank_in_use = command_regs_key_claim;
    for (int f = 0; f < FILTERS; f++) begin
      if (bloom_regs_holds[f]) begin
        bank_in_use[bloom_regs_family[f]] = 1'b1;
      end
    end
  end

  key_write_refused_slverr :
  assert property (@(posedge clk) disable iff (!rst_n)
    key_refused |=> s_axil_bvalid && s_axil_bresp == RESP_SLVERR);

  // ==========================================================================
  // Second table base, retired ways and counter banks
  // ==========================================================================

  typedef logic [AXIL_DATA_BITS-1:0] word_t;

  function automatic word_t merge(input word_t old_value, input word_t data,
                                  input logic [3:0] strobe);
    word_t result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strobe[lane] ? data[8*lane+:8] : old_value[8*lane+:8];
    end
    return result;
  endfunction

  localparam logic [AXIL_ADDR_BITS-1:0] TABLE_BASE1_LO = 12'h070;
  localparam logic [AXIL_ADDR_BITS-1:0] TABLE_BASE1_HI = 12'h074;
  localparam logic [AXIL_ADDR_BITS-1:0] CACHE_RETIRED = 12'h078;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int COUNTERS_LOW = 'h100;
  localparam int COUNTERS_HIGH = 'h300;
  localparam int BANK_COUNTERS = 32;
  localparam int BANK_BYTES = 8 * BANK_COUNTERS;

  logic  base1_low_write;
  logic  base1_high_write;
  logic  new_register_write;
  logic  counter_read;
  logic  counter_hole_read;
  int    read_offset;
  int    counter_number;
  word_t counter_word;

  assign base1_low_write = write_fire && (write_address_q == TABLE_BASE1_LO);
  assign base1_high_write = write_fire && (write_address_q == TABLE_BASE1_HI);
  assign new_register_write = base1_low_write || base1_high_write
                           || (write_fire && write_address_q == CACHE_RETIRED);
  assign read_offset = int'(read_address_q);

  // Counter number from the read address, both banks
  always_comb begin
    counter_number = int'(COUNTERS);
    if (read_offset >= COUNTERS_LOW && read_offset < COUNTERS_LOW + BANK_BYTES) begin
      counter_number = (read_offset - COUNTERS_LOW) / 8;
    end else if (read_offset >= COUNTERS_HIGH && read_offset < COUNTERS_HIGH + BANK_BYTES) begin
      counter_number = BANK_COUNTERS + (read_offset - COUNTERS_HIGH) / 8;
    end
    counter_read = read_fire && counter_number < int'(COUNTERS);
    counter_hole_read = read_fire && read_offset >= COUNTERS_HIGH
                     && read_offset < COUNTERS_HIGH + BANK_BYTES
                     && counter_number >= int'(COUNTERS);
    counter_word = '0;
    for (int n = 0; n < COUNTERS; n++) begin
      if (n == counter_number) begin
        counter_word = read_address_q[2] ? counters_regs_snapshot[n][63:32]
                                         : counters_regs_snapshot[n][31:0];
      end
    end
  end

  new_register_write_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
    new_register_write |=> s_axil_bvalid && s_axil_bresp == RESP_OKAY);

  table_base1_only_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    !base1_low_write && !base1_high_write |=> $stable(
      regs_config.table_base1
  ));

  if (CHANNELS > 1) begin : g_two_channels
    table_base1_low_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      base1_low_write |=> regs_config.table_base1 == {
        $past(
        regs_config.table_base1[63:32]
    ), merge(
        $past(regs_config.table_base1[31:0]), $past(write_data_q), $past(write_strobe_q)
    )});

    table_base1_high_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      base1_high_write |=> regs_config.table_base1 == {
        merge(
        $past(regs_config.table_base1[63:32]), $past(write_data_q), $past(write_strobe_q)
    ), $past(
        regs_config.table_base1[31:0]
    )});
  end else begin : g_one_channel
    table_base1_zero :
    assert property (@(posedge clk) disable iff (!rst_n) regs_config.table_base1 == '0);
  end

  table_base1_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_fire && (read_address_q == TABLE_BASE1_LO || read_address_q == TABLE_BASE1_HI)
    |=> s_axil_rresp == RESP_OKAY && s_axil_rdata == $past(
      read_address_q[2] ? regs_config.table_base1[63:32] : regs_config.table_base1[31:0]
  ));

  // Registered before the read mux, as the reassembly status
  cache_retired_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_fire && (read_address_q == CACHE_RETIRED) |=> s_axil_rresp == RESP_OKAY
    && s_axil_rdata == $past(
      word_t'(cache_regs_retired), 2
  ));

  counter_read_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    counter_read |=> s_axil_rresp == RESP_OKAY && s_axil_rdata == $past(
      counter_word
  ));

  counter_hole_slverr :
  assert property (@(posedge clk) disable iff (!rst_n)
    counter_hole_read |=> s_axil_rresp == RESP_SLVERR && s_axil_rdata == '0);

endmodule

bind dmsn_regs dmsn_regs_checker u_regs_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .s_axil_awaddr         (s_axil_awaddr),
    .s_axil_awvalid        (s_axil_awvalid),
    .s_axil_awready        (s_axil_awready),
    .s_axil_wdata          (s_axil_wdata),
    .s_axil_wstrb          (s_axil_wstrb),
    .s_axil_wvalid         (s_axil_wvalid),
    .s_axil_wready         (s_axil_wready),
    .s_axil_bresp          (s_axil_bresp),
    .s_axil_bvalid         (s_axil_bvalid),
    .s_axil_bready         (s_axil_bready),
    .s_axil_araddr         (s_axil_araddr),
    .s_axil_arvalid        (s_axil_arvalid),
    .s_axil_arready        (s_axil_arready),
    .s_axil_rdata          (s_axil_rdata),
    .s_axil_rresp          (s_axil_rresp),
    .s_axil_rvalid         (s_axil_rvalid),
    .s_axil_rready         (s_axil_rready),
    .command_regs_key_claim(command_regs_key_claim),
    .bloom_regs_family     (bloom_regs_family),
    .bloom_regs_holds      (bloom_regs_holds),
    .write_fire            (write_fire),
    .write_key             (write_key),
    .write_key_bank        (write_address_q[dmsn_regs_pkg::KEY_BANK_BIT]),
    .write_address_q       (write_address_q),
    .write_data_q          (write_data_q),
    .write_strobe_q        (write_strobe_q),
    .read_fire             (read_fire),
    .read_address_q        (read_address_q),
    .regs_config           (regs_config),
    .cache_regs_retired    (cache_regs_retired),
    .counters_regs_snapshot(counters_regs_snapshot)
);
