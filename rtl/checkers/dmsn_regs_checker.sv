// ============================================================================
// dmsn_regs_checker.sv : register file assertions
// ============================================================================

module dmsn_regs_checker
  import dmsn_pkg::*;
#(
    parameter type triangles_t = logic [FAMILIES-1:0][DISTANCES-1:0][KEY_TRIANGLE_BITS-1:0]
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic               [AXIL_ADDR_BITS-1:0] s_axil_awaddr,
    input logic                                    s_axil_awvalid,
    input logic                                    s_axil_awready,
    input logic               [AXIL_DATA_BITS-1:0] s_axil_wdata,
    input logic               [               3:0] s_axil_wstrb,
    input logic                                    s_axil_wvalid,
    input logic                                    s_axil_wready,
    input logic               [               1:0] s_axil_bresp,
    input logic                                    s_axil_bvalid,
    input logic                                    s_axil_bready,
    input logic               [AXIL_ADDR_BITS-1:0] s_axil_araddr,
    input logic                                    s_axil_arvalid,
    input logic                                    s_axil_arready,
    input logic               [AXIL_DATA_BITS-1:0] s_axil_rdata,
    input logic               [               1:0] s_axil_rresp,
    input logic                                    s_axil_rvalid,
    input logic                                    s_axil_rready,
    input causes_t                                 causes_q,
    input causes_t                                 int_status_q,
    input causes_t                                 int_enable_q,
    input logic                                    irq,
    input logic                                    init_done,
    input key_banks_t                              regs_key,
    input logic                                    regs_command_key_flush,
    input bank_flags_t                             command_regs_key_claim,
    input filter_flags_t                           bloom_regs_family,
    input filter_flags_t                           bloom_regs_holds,
    input logic                                    write_fire,
    input logic                                    write_key,
    input logic                                    write_key_bank,
    input logic                                    key_write_accept,
    input triangles_t                              key_lower_q,
    input triangles_t                              key_upper_q,
    input logic               [AXIL_ADDR_BITS-1:0] write_address_q,
    input logic               [AXIL_DATA_BITS-1:0] write_data_q,
    input logic               [               3:0] write_strobe_q,
    input logic                                    read_fire,
    input logic               [AXIL_ADDR_BITS-1:0] read_address_q,
    input config_t                                 regs_config,
    input reassembly_status_t                      reassembly_regs_status,
    input parity_event_t                           bloom_parity_event,
    input parity_event_t                           cache_parity_event,
    input parity_event_t                           parity_log_q,
    input logic                                    parity_overflow_q,
    input cache_retired_t                          cache_regs_retired,
    input logic [int'(COUNTERS)-1:0][GEN_BITS-1:0] counters_regs_snapshot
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

  // ==========================================================================
  // Key banks
  // ==========================================================================

  typedef logic [KEY_TRIANGLE_BITS-1:0] triangle_t;

  bank_flags_t                                               bank_in_use;
  key_banks_t                                                key_expected;
  logic        [$bits(key_banks_t)+2*$bits(triangles_t)-1:0] key_state;
  logic                                                      key_write;
  logic                                                      key_refused;

  assign key_state   = {regs_key, key_lower_q, key_upper_q};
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

  // Row r of L U is the XOR of the rows of U that row r of L selects
  always_comb begin
    for (int b = 0; b < FAMILIES; b++) begin
      for (int d = 0; d < DISTANCES; d++) begin
        for (int r = 0; r < 8; r++) begin
          key_expected[b][d][r] = upper_row(key_upper_q[b][d], r);
          for (int k = 0; k < r; k++) begin
            if (key_lower_q[b][d][r*(r-1)/2+k]) begin
              key_expected[b][d][r] ^= upper_row(key_upper_q[b][d], k);
            end
          end
        end
      end
    end
  end

  function automatic byte_t upper_row(input triangle_t upper, input int row);
    byte_t result;
    result = byte_t'(1) << row;
    for (int c = row + 1; c < 8; c++) begin
      result[c] = upper[c*(c-1)/2+row];
    end
    return result;
  endfunction

  key_write_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    key_write_accept |-> key_write && !key_refused);

  key_write_free_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
    key_write && !key_refused |-> key_write_accept);

  key_write_refused_slverr :
  assert property (@(posedge clk) disable iff (!rst_n)
    key_refused |=> s_axil_bvalid && s_axil_bresp == RESP_SLVERR);

  key_write_refused_kept :
  assert property (@(posedge clk) disable iff (!rst_n) key_refused |=> $stable(key_state));

  key_changes_only_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) !key_write_accept |=> $stable(key_state));

  key_is_product :
  assert property (@(posedge clk) disable iff (!rst_n) regs_key == key_expected);

  key_flush_follows_write :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 regs_command_key_flush == $past(
      key_write_accept
  ));

  // ==========================================================================
  // Reassembly registers
  // ==========================================================================

  typedef logic [AXIL_DATA_BITS-1:0] word_t;

  localparam logic [AXIL_ADDR_BITS-1:0] CTRL = 12'h008;
  localparam logic [AXIL_ADDR_BITS-1:0] HOLD_WINDOW = 12'h060;
  localparam logic [AXIL_ADDR_BITS-1:0] HOLD_LIMIT = 12'h064;
  localparam logic [AXIL_ADDR_BITS-1:0] REASSEMBLY_STATUS = 12'h068;
  localparam int CTRL_REASSEMBLY = 4;
  localparam word_t HOLD_WINDOW_RESET = 32'h0000_ffff;
  localparam word_t HOLD_WINDOW_MASK = 32'h7fff_ffff;
  localparam word_t HOLD_LIMIT_RESET = 32'd4096;

  function automatic word_t merge(input word_t old_value, input word_t data,
                                  input logic [3:0] strobe);
    word_t result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strobe[lane] ? data[8*lane+:8] : old_value[8*lane+:8];
    end
    return result;
  endfunction

  word_t reassembly_status_word;
  logic  reassembly_write;
  logic  ctrl_write;
  logic  written_enable;

  assign reassembly_status_word = {
    7'(reassembly_regs_status.entries),
    9'(reassembly_regs_status.descriptors),
    16'(reassembly_regs_status.lines)
  };
  assign reassembly_write = write_fire
      && (write_address_q == CTRL || write_address_q == HOLD_WINDOW
          || write_address_q == HOLD_LIMIT);
  assign ctrl_write = write_fire && (write_address_q == CTRL) && write_strobe_q[0];
  assign written_enable = write_data_q[CTRL_REASSEMBLY];

  reassembly_reset_values :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !regs_config.reassembly_enable
               && (regs_config.hold_window == HOLD_WINDOW_RESET)
               && (regs_config.hold_limit == HOLD_LIMIT_RESET));

  hold_window_top_bit_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_config.hold_window[SEQ_BITS-1]);

  reassembly_config_only_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) !reassembly_write |=> $stable(
      {regs_config.reassembly_enable, regs_config.hold_window, regs_config.hold_limit}
  ));

  // The enable changes at the edge that ends the write's acceptance cycle, the
  // same edge that raises the response
  reassembly_enable_follows_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_write |=> s_axil_bvalid && (regs_config.reassembly_enable == $past(
      written_enable
  )));

  hold_window_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_fire && (write_address_q == HOLD_WINDOW) |=> regs_config.hold_window == (merge(
      $past(regs_config.hold_window), $past(write_data_q), $past(write_strobe_q)
  ) & HOLD_WINDOW_MASK));

  hold_limit_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_fire && (write_address_q == HOLD_LIMIT) |=> regs_config.hold_limit == merge(
      $past(regs_config.hold_limit), $past(write_data_q), $past(write_strobe_q)
  ));

  hold_window_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_fire && (read_address_q == HOLD_WINDOW) |=> s_axil_rdata == $past(
      regs_config.hold_window
  ));

  hold_limit_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_fire && (read_address_q == HOLD_LIMIT) |=> s_axil_rdata == $past(
      regs_config.hold_limit
  ));

  // The status is registered before the read mux, so a read returns the
  // unit's status of the cycle before the read is taken
  reassembly_status_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_fire && (read_address_q == REASSEMBLY_STATUS) |=> s_axil_rdata == $past(
      reassembly_status_word, 2
  ));

  // ==========================================================================
  // Parity log
  // ==========================================================================

  localparam logic [AXIL_ADDR_BITS-1:0] PARITY_LOG = 12'h06c;
  localparam int CTRL_SCRUB_ENABLE = 5;

  logic          log_clear;
  logic          bloom_event;
  logic          cache_event;
  parity_event_t event_kept;
  word_t         log_word;

  assign log_clear = write_fire && (write_address_q == PARITY_LOG) && write_strobe_q[3]
                  && write_data_q[31];
  assign bloom_event = bloom_parity_event.valid;
  assign cache_event = cache_parity_event.valid;
  assign event_kept = cache_event ? cache_parity_event : bloom_parity_event;
  assign log_word = {
    parity_log_q.valid,
    parity_overflow_q,
    10'd0,
    parity_log_q.array,
    parity_log_q.kind,
    parity_log_q.location
  };

  scrub_reset_value :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !regs_config.scrub_enable
                                                        && !parity_log_q.valid
                                                        && !parity_overflow_q);

  scrub_follows_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_write ##1 init_done |=> regs_config.scrub_enable == $past(
      write_data_q[CTRL_SCRUB_ENABLE], 2
  ));

  scrub_waits_for_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
    !init_done |=> !regs_config.scrub_enable);

  log_takes_latest_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    bloom_event || cache_event |=> parity_log_q == $past(
      event_kept
  ));

  log_tie_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
    bloom_event && cache_event |=> parity_overflow_q);

  log_event_over_valid_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bloom_event || cache_event) && parity_log_q.valid && !log_clear |=> parity_overflow_q);

  // An event meeting the clearing write is kept as the only one
  log_event_wins_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    log_clear && (bloom_event != cache_event) |=> parity_log_q.valid && !parity_overflow_q);

  log_single_event_into_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    !parity_log_q.valid && (bloom_event != cache_event) |=> !parity_overflow_q);

  log_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
    log_clear && !bloom_event && !cache_event |=> (parity_log_q == '0) && !parity_overflow_q);

  log_kept_otherwise :
  assert property (@(posedge clk) disable iff (!rst_n)
    !log_clear && !bloom_event && !cache_event |=> $stable(
      {parity_log_q, parity_overflow_q}
  ));

  log_overflow_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) parity_overflow_q |-> parity_log_q.valid);

  log_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_fire && (read_address_q == PARITY_LOG) |=> s_axil_rdata == $past(
      log_word
  ));

  // ==========================================================================
  // Second table base, retired ways and counter banks
  // ==========================================================================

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
    !base1_low_write && !base1_high_write |=> $stable(regs_config.table_base1));

  if (CHANNELS > 1) begin : g_two_channels
    table_base1_low_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      base1_low_write |=> regs_config.table_base1 == {
        $past(regs_config.table_base1[63:32]),
        merge($past(regs_config.table_base1[31:0]), $past(write_data_q), $past(write_strobe_q))
      });

    table_base1_high_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      base1_high_write |=> regs_config.table_base1 == {
        merge($past(regs_config.table_base1[63:32]), $past(write_data_q), $past(write_strobe_q)),
        $past(regs_config.table_base1[31:0])
      });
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
    counter_read |=> s_axil_rresp == RESP_OKAY && s_axil_rdata == $past(counter_word));

  counter_hole_slverr :
  assert property (@(posedge clk) disable iff (!rst_n)
    counter_hole_read |=> s_axil_rresp == RESP_SLVERR && s_axil_rdata == '0);

  // ==========================================================================
  // Policing registers and release
  // ==========================================================================

  localparam logic [AXIL_ADDR_BITS-1:0] VERSION = 12'h058;
  localparam logic [AXIL_ADDR_BITS-1:0] POLICE_ENABLE = 12'h07c;
  localparam int POLICE_GROUP_BASE = 'h400;
  localparam int POLICE_GROUP_END = POLICE_GROUP_BASE + 4 * GROUPS;
  localparam int POLICE_WINDOW_END = 'h500;

  logic   enable_write;
  logic   group_write;
  logic   group_read;
  logic   group_hole_read;
  group_t write_group;
  group_t read_group;
  word_t  group_word_written;
  word_t  enable_word_written;
  word_t  group_word_read;
  int     write_offset;

  assign write_offset = int'(write_address_q);
  assign enable_write = write_fire && (write_address_q == POLICE_ENABLE);
  assign group_write = write_fire && write_offset >= POLICE_GROUP_BASE
                    && write_offset < POLICE_GROUP_END;
  assign group_read = read_fire && read_offset >= POLICE_GROUP_BASE
                   && read_offset < POLICE_GROUP_END;
  assign group_hole_read = read_fire && read_offset >= POLICE_GROUP_END
                        && read_offset < POLICE_WINDOW_END;
  assign write_group = group_t'((write_offset - POLICE_GROUP_BASE) / 4);
  assign read_group = group_t'((read_offset - POLICE_GROUP_BASE) / 4);
  assign group_word_written = merge(
      {8'd0, regs_config.police_burst[write_group], regs_config.police_rate[write_group]},
      write_data_q, write_strobe_q);
  assign group_word_read = {
    8'd0, regs_config.police_burst[read_group], regs_config.police_rate[read_group]
  };
  assign enable_word_written = merge(word_t'(regs_config.police_enable), write_data_q,
                                     write_strobe_q);

  police_reset_values :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> regs_config.police_enable == '0 && regs_config.police_rate == '0
                          && regs_config.police_burst == '0);

  police_only_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    !enable_write && !group_write |=> $stable(
      {regs_config.police_enable, regs_config.police_rate, regs_config.police_burst}
  ));

  // The new value is in force from the cycle the response is raised
  police_enable_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    enable_write |=> s_axil_bvalid && s_axil_bresp == RESP_OKAY
                     && word_t'(regs_config.police_enable) == $past(
      enable_word_written & 32'h0000_ffff
  ));

  police_group_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_write |=> s_axil_bvalid && s_axil_bresp == RESP_OKAY
                    && {8'd0, regs_config.police_burst[$past(write_group)],
                        regs_config.police_rate[$past(write_group)]} == $past(
      group_word_written & 32'h00ff_ffff
  ));

  police_group_write_others_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_write |=> $stable(regs_config.police_enable));

  police_enable_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_fire && (read_address_q == POLICE_ENABLE) |=> s_axil_rresp == RESP_OKAY
    && s_axil_rdata == $past(
      word_t'(regs_config.police_enable)
  ));

  police_group_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_read |=> s_axil_rresp == RESP_OKAY && s_axil_rdata == $past(
      group_word_read
  ));

  police_window_hole_slverr :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_hole_read |=> s_axil_rresp == RESP_SLVERR && s_axil_rdata == '0);

  version_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_fire && (read_address_q == VERSION) |=> s_axil_rresp == RESP_OKAY
    && s_axil_rdata == {16'd0, RELEASE_MAJOR, RELEASE_MINOR});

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
    .causes_q              (causes_q),
    .int_status_q          (int_status_q),
    .int_enable_q          (int_enable_q),
    .irq                   (irq),
    .init_done             (init_done),
    .regs_key              (regs_key),
    .regs_command_key_flush(regs_command_key_flush),
    .command_regs_key_claim(command_regs_key_claim),
    .bloom_regs_family     (bloom_regs_family),
    .bloom_regs_holds      (bloom_regs_holds),
    .write_fire            (write_fire),
    .write_key             (write_key),
    .write_key_bank        (write_key_bank),
    .key_write_accept      (key_write_accept),
    .key_lower_q           (key_lower_q),
    .key_upper_q           (key_upper_q),
    .write_address_q       (write_address_q),
    .write_data_q          (write_data_q),
    .write_strobe_q        (write_strobe_q),
    .read_fire             (read_fire),
    .read_address_q        (read_address_q),
    .regs_config           (regs_config),
    .reassembly_regs_status(reassembly_regs_status),
    .bloom_parity_event    (bloom_regs_parity_event),
    .cache_parity_event    (cache_regs_parity_event),
    .parity_log_q          (parity_log_q),
    .parity_overflow_q     (parity_overflow_q),
    .cache_regs_retired    (cache_regs_retired),
    .counters_regs_snapshot(counters_regs_snapshot)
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
    input logic                             clk,
    input logic                             rst_n,
    input causes_t                          causes_q,
    input logic                             drain_reached,
    input logic                             irq,
    input logic        [               1:0] s_axil_bresp,
    input logic                             s_axil_bvalid,
    input logic        [               1:0] s_axil_rresp,
    input logic                             s_axil_rvalid,
    input logic                             write_fire,
    input logic                             write_key,
    input logic                             write_key_bank,
    input logic                             key_write_accept,
    input bank_flags_t                      bank_in_use,
    input logic        [AXIL_ADDR_BITS-1:0] write_address_q,
    input logic        [AXIL_DATA_BITS-1:0] write_data_q,
    input logic        [               3:0] write_strobe_q,
    input config_t                          regs_config,
    input logic                             bloom_event,
    input logic                             cache_event,
    input logic                             log_valid,
    input logic                             log_clear
);

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [AXIL_ADDR_BITS-1:0] CTRL = 12'h008;
  localparam int CTRL_REASSEMBLY = 4;
  localparam int CTRL_SCRUB_ENABLE = 5;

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

  cause_parity_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) causes_q[CAUSE_PARITY_CORRECTED]);

  cause_parity_hard :
  cover property (@(posedge clk) disable iff (!rst_n) causes_q[CAUSE_PARITY_HARD]);

  irq_raised :
  cover property (@(posedge clk) disable iff (!rst_n) irq);

  write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && (s_axil_bresp == RESP_SLVERR));

  read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && (s_axil_rresp == RESP_SLVERR));

  // Key writes
  key_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n) write_fire && write_key && !key_write_accept);

  key_write_bank_a :
  cover property (@(posedge clk) disable iff (!rst_n)
    key_write_accept && write_key_bank == FAMILY_A);

  key_write_bank_b :
  cover property (@(posedge clk) disable iff (!rst_n)
    key_write_accept && write_key_bank == FAMILY_B);

  key_write_other_bank_in_use :
  cover property (@(posedge clk) disable iff (!rst_n)
    key_write_accept && bank_in_use[!write_key_bank]);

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
// verilator lint_on DECLFILENAME

bind dmsn_regs dmsn_regs_cover u_regs_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .causes_q        (causes_q),
    .drain_reached   (drain_reached_q),
    .irq             (irq),
    .s_axil_bresp    (s_axil_bresp),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_rresp    (s_axil_rresp),
    .s_axil_rvalid   (s_axil_rvalid),
    .write_fire      (write_fire),
    .write_key       (write_key),
    .write_key_bank  (write_key_bank),
    .key_write_accept(key_write_accept),
    .bank_in_use     (bank_in_use),
    .write_address_q (write_address_q),
    .write_data_q    (write_data_q),
    .write_strobe_q  (write_strobe_q),
    .regs_config     (regs_config),
    .bloom_event     (bloom_regs_parity_event.valid),
    .cache_event     (cache_regs_parity_event.valid),
    .log_valid       (parity_log_q.valid),
    .log_clear       (parity_log_clear)
);
