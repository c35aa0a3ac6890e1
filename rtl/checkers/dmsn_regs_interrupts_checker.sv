// ============================================================================
// dmsn_regs_interrupts_checker.sv : interrupt status and irq assertions
// ============================================================================

module dmsn_regs_interrupts_checker
  import dmsn_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input causes_t causes_q,
    input causes_t int_status_q,
    input causes_t int_enable_q,
    input logic    irq
);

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

endmodule

bind dmsn_regs_interrupts dmsn_regs_interrupts_checker u_interrupts_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .causes_q    (causes_q),
    .int_status_q(int_status_q),
    .int_enable_q(int_enable_q),
    .irq         (irq)
);
