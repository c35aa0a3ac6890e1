// ============================================================================
// dmsn_regs_parity_checker.sv : parity log and scrub enable assertions
// ============================================================================

module dmsn_regs_parity_checker
  import dmsn_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic          [AXIL_DATA_BITS-1:0] s_axil_rdata,
    input logic                               init_done,
    input logic                               write_fire,
    input logic          [AXIL_ADDR_BITS-1:0] write_address_q,
    input logic          [AXIL_DATA_BITS-1:0] write_data_q,
    input logic          [               3:0] write_strobe_q,
    input logic                               read_fire,
    input logic          [AXIL_ADDR_BITS-1:0] read_address_q,
    input config_t                            regs_config,
    input parity_event_t                      bloom_parity_event,
    input parity_event_t                      cache_parity_event,
    input parity_event_t                      parity_log_q,
    input logic                               parity_overflow_q
);

  typedef logic [AXIL_DATA_BITS-1:0] word_t;

  localparam logic [AXIL_ADDR_BITS-1:0] CTRL = 12'h008;
  localparam logic [AXIL_ADDR_BITS-1:0] PARITY_LOG = 12'h06c;
  localparam int CTRL_SCRUB_ENABLE = 5;

  logic          ctrl_write;
  logic          log_clear;
  logic          bloom_event;
  logic          cache_event;
  parity_event_t event_kept;
  word_t         log_word;

  assign ctrl_write = write_fire && (write_address_q == CTRL) && write_strobe_q[0];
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
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |=> !regs_config.scrub_enable);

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

endmodule

bind dmsn_regs dmsn_regs_parity_checker u_parity_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axil_rdata      (s_axil_rdata),
    .init_done         (init_done),
    .write_fire        (write_fire),
    .write_address_q   (write_address_q),
    .write_data_q      (write_data_q),
    .write_strobe_q    (write_strobe_q),
    .read_fire         (read_fire),
    .read_address_q    (read_address_q),
    .regs_config       (regs_config),
    .bloom_parity_event(bloom_regs_parity_event),
    .cache_parity_event(cache_regs_parity_event),
    .parity_log_q      (parity_log_q),
    .parity_overflow_q (parity_overflow_q)
);
