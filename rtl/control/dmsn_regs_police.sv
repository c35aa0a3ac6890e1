// ============================================================================
// dmsn_regs_police.sv : policing enable, rate and burst registers
// ============================================================================

module dmsn_regs_police
  import dmsn_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               regs_police_write,
    input  logic          [AXIL_ADDR_BITS-1:0] regs_police_write_address,
    input  logic          [AXIL_DATA_BITS-1:0] regs_police_write_data,
    input  logic          [               3:0] regs_police_write_strobe,
    input  logic          [AXIL_ADDR_BITS-1:0] regs_police_read_address,
    output logic                               police_regs_write_hit,
    output logic                               police_regs_read_hit,
    output logic          [AXIL_DATA_BITS-1:0] police_regs_read_value,
    output group_mask_t                        police_regs_enable,
    output police_rate_t  [        GROUPS-1:0] police_regs_rate,
    output police_burst_t [        GROUPS-1:0] police_regs_burst
);

  typedef logic [AXIL_DATA_BITS-1:0] word_t;
  typedef logic [AXIL_ADDR_BITS-1:0] address_t;

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam address_t ADDRESS_POLICE_ENABLE = 12'h07c;
  localparam address_t ADDRESS_POLICE_GROUP = 12'h400;

  // Group g sits at 0x400 + 4g, so bits 5:2 select the group
  localparam int GROUP_LSB = 2;
  localparam int GROUP_WINDOW_LSB = GROUP_LSB + GROUP_BITS;

  localparam int RATE_LSB = 0;
  localparam int BURST_LSB = 16;

  if (GROUPS != (1 << GROUP_BITS) || BURST_LSB < POLICE_RATE_BITS
      || BURST_LSB + POLICE_BURST_BITS > AXIL_DATA_BITS) begin : g_field_check
    $error("policing fields must fit POLICE_GROUP");
  end

  function automatic word_t merge(input word_t old_value, input word_t data,
                                  input logic [3:0] strobe);
    word_t result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strobe[lane] ? data[8*lane+:8] : old_value[8*lane+:8];
    end
    return result;
  endfunction

  function automatic logic group_address(input logic [AXIL_ADDR_BITS-1:GROUP_WINDOW_LSB] window);
    return window == ADDRESS_POLICE_GROUP[AXIL_ADDR_BITS-1:GROUP_WINDOW_LSB];
  endfunction

  function automatic word_t group_word(input police_rate_t rate, input police_burst_t burst);
    word_t word;
    word = '0;
    word[RATE_LSB+:POLICE_RATE_BITS] = rate;
    word[BURST_LSB+:POLICE_BURST_BITS] = burst;
    return word;
  endfunction

  // ==========================================================================
  // Writes
  // ==========================================================================

  group_mask_t                enable_q;
  police_rate_t  [GROUPS-1:0] rate_q;
  police_burst_t [GROUPS-1:0] burst_q;
  logic                       write_enable;
  logic                       write_group;
  group_t                     write_group_index;
  word_t                      enable_word;
  group_mask_t                enable_merged;
  police_rate_t               rate_merged;
  police_burst_t              burst_merged;
  word_t                      group_merged;

  assign write_enable = regs_police_write_address == ADDRESS_POLICE_ENABLE;
  assign write_group = group_address(regs_police_write_address[AXIL_ADDR_BITS-1:GROUP_WINDOW_LSB]);
  assign write_group_index = regs_police_write_address[GROUP_LSB+:GROUP_BITS];
  assign police_regs_write_hit = write_enable || write_group;

  assign enable_word = merge(word_t'(enable_q), regs_police_write_data, regs_police_write_strobe);
  assign group_merged = merge(
      group_word(
          rate_q[write_group_index], burst_q[write_group_index]
      ),
      regs_police_write_data,
      regs_police_write_strobe
  );
  assign enable_merged = enable_word[GROUPS-1:0];
  assign rate_merged = group_merged[RATE_LSB+:POLICE_RATE_BITS];
  assign burst_merged = group_merged[BURST_LSB+:POLICE_BURST_BITS];

  // Bits above the fields read zero, so writes to them are dropped
  wire reserved_unused;
  assign reserved_unused = ^{enable_word[AXIL_DATA_BITS-1:GROUPS],
                             group_merged[AXIL_DATA_BITS-1:BURST_LSB+POLICE_BURST_BITS]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
      rate_q   <= '0;
      burst_q  <= '0;
    end else if (regs_police_write) begin
      if (write_enable) begin
        enable_q <= enable_merged;
      end
      if (write_group) begin
        rate_q[write_group_index]  <= rate_merged;
        burst_q[write_group_index] <= burst_merged;
      end
    end
  end

  assign police_regs_enable = enable_q;
  assign police_regs_rate   = rate_q;
  assign police_regs_burst  = burst_q;

  // ==========================================================================
  // Reads
  // ==========================================================================

  logic   read_enable;
  logic   read_group;
  group_t read_group_index;

  assign read_enable = regs_police_read_address == ADDRESS_POLICE_ENABLE;
  assign read_group = group_address(regs_police_read_address[AXIL_ADDR_BITS-1:GROUP_WINDOW_LSB]);
  assign read_group_index = regs_police_read_address[GROUP_LSB+:GROUP_BITS];
  assign police_regs_read_hit = read_enable || read_group;

  always_comb begin
    police_regs_read_value = '0;
    if (read_enable) begin
      police_regs_read_value = word_t'(enable_q);
    end else if (read_group) begin
      police_regs_read_value = group_word(rate_q[read_group_index], burst_q[read_group_index]);
    end
  end

endmodule
