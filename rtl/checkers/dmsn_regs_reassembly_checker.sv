// ============================================================================
// dmsn_regs_reassembly_checker.sv : reassembly register assertions
// ============================================================================

module dmsn_regs_reassembly_checker
  import dmsn_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    s_axil_bvalid,
    input logic               [AXIL_DATA_BITS-1:0] s_axil_rdata,
    input logic                                    write_fire,
    input logic               [AXIL_ADDR_BITS-1:0] write_address_q,
    input logic               [AXIL_DATA_BITS-1:0] write_data_q,
    input logic               [               3:0] write_strobe_q,
    input logic                                    read_fire,
    input logic               [AXIL_ADDR_BITS-1:0] read_address_q,
    input config_t                                 regs_config,
    input reassembly_status_t                      reassembly_regs_status
);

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

  // The enable changes at the edge after the write fires, the same edge that
  // raises the response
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

endmodule

bind dmsn_regs dmsn_regs_reassembly_checker u_reassembly_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .s_axil_bvalid         (s_axil_bvalid),
    .s_axil_rdata          (s_axil_rdata),
    .write_fire            (write_fire),
    .write_address_q       (write_address_q),
    .write_data_q          (write_data_q),
    .write_strobe_q        (write_strobe_q),
    .read_fire             (read_fire),
    .read_address_q        (read_address_q),
    .regs_config           (regs_config),
    .reassembly_regs_status(reassembly_regs_status)
);
