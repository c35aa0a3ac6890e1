// ============================================================================
// dmsn_regs_interrupts_cover.sv : interrupt cause and irq cover points
// ============================================================================

module dmsn_regs_interrupts_cover
  import dmsn_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input causes_t causes_q,
    input logic    drain_reached,
    input logic    irq
);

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

endmodule

bind dmsn_regs_interrupts dmsn_regs_interrupts_cover u_interrupts_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .causes_q     (causes_q),
    .drain_reached(drain_reached_q),
    .irq          (irq)
);
