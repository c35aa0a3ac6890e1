// ============================================================================
// dmsn_regs_police_checker.sv : policing and version register assertions
// ============================================================================

module dmsn_regs_police_checker
  import dmsn_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic    [               1:0] s_axil_bresp,
    input logic                         s_axil_bvalid,
    input logic    [AXIL_DATA_BITS-1:0] s_axil_rdata,
    input logic    [               1:0] s_axil_rresp,
    input logic                         write_fire,
    input logic    [AXIL_ADDR_BITS-1:0] write_address_q,
    input logic    [AXIL_DATA_BITS-1:0] write_data_q,
    input logic    [               3:0] write_strobe_q,
    input logic                         read_fire,
    input logic    [AXIL_ADDR_BITS-1:0] read_address_q,
    input config_t                      regs_config
);

  typedef logic [AXIL_DATA_BITS-1:0] word_t;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [AXIL_ADDR_BITS-1:0] VERSION = 12'h058;
  localparam logic [AXIL_ADDR_BITS-1:0] POLICE_ENABLE = 12'h07c;
  localparam int POLICE_GROUP_BASE = 'h400;
  localparam int POLICE_GROUP_END = POLICE_GROUP_BASE + 4 * GROUPS;
  localparam int POLICE_WINDOW_END = 'h500;

  function automatic word_t merge(input word_t old_value, input word_t data,
                                  input logic [3:0] strobe);
    word_t result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strobe[lane] ? data[8*lane+:8] : old_value[8*lane+:8];
    end
    return result;
  endfunction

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
  int     read_offset;

  assign read_offset = int'(read_address_q);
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
      {
        8'd0, regs_config.police_burst[write_group], regs_config.police_rate[write_group]
      },
      write_data_q,
      write_strobe_q
  );
  assign group_word_read = {
    8'd0, regs_config.police_burst[read_group], regs_config.police_rate[read_group]
  };
  assign enable_word_written = merge(
      word_t'(regs_config.police_enable), write_data_q, write_strobe_q
  );

  police_reset_values :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> regs_config.police_enable == '0 && regs_config.police_rate == '0
                          && regs_config.police_burst == '0);

  police_only_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) !enable_write && !group_write |=> $stable(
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
                    && {8'd0, regs_config.police_burst[$past(
      write_group
  )], regs_config.police_rate[$past(
      write_group
  )]} == $past(
      group_word_written & 32'h00ff_ffff
  ));

  police_group_write_others_kept :
  assert property (@(posedge clk) disable iff (!rst_n) group_write |=> $stable(
      regs_config.police_enable
  ));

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

bind dmsn_regs dmsn_regs_police_checker u_police_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .write_fire     (write_fire),
    .write_address_q(write_address_q),
    .write_data_q   (write_data_q),
    .write_strobe_q (write_strobe_q),
    .read_fire      (read_fire),
    .read_address_q (read_address_q),
    .regs_config    (regs_config)
);
