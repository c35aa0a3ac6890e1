// ============================================================================
// dmsn_regs_interrupts.sv : interrupt status, drain compare and irq
// ============================================================================

module dmsn_regs_interrupts
  import dmsn_pkg::*;
  import dmsn_regs_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  causes_t                      causes,
    input  gen_t                         release_regs_oldest_gen,
    input  gen_t                         drain_gen_q,
    input  causes_t                      int_enable_q,
    input  logic                         write_fire,
    input  logic    [AXIL_ADDR_BITS-1:0] write_address_q,
    input  word_t                        write_data_q,
    input  logic    [               3:0] write_strobe_q,
    output causes_t                      int_status_q,
    output logic                         irq
);

  causes_t causes_q;
  causes_t status_clear;
  logic    drain_reached_q;
  logic    oldest_high_above_q;
  logic    oldest_high_equal_q;
  logic    oldest_low_reached_q;

  // W1C clears only the bytes written
  assign status_clear = (write_fire && write_address_q == ADDRESS_INT_STATUS) ? causes_t'(merge(
      '0, write_data_q, write_strobe_q
  )) : '0;

  // Drain compare in halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_high_above_q  <= 1'b0;
      oldest_high_equal_q  <= 1'b0;
      oldest_low_reached_q <= 1'b0;
      drain_reached_q      <= 1'b0;
      causes_q             <= '0;
      int_status_q         <= '0;
      irq                  <= 1'b0;
    end else begin
      oldest_high_above_q <= release_regs_oldest_gen[63:32] > drain_gen_q[63:32];
      oldest_high_equal_q <= release_regs_oldest_gen[63:32] == drain_gen_q[63:32];
      oldest_low_reached_q <= release_regs_oldest_gen[31:0] >= drain_gen_q[31:0];
      drain_reached_q <= oldest_high_above_q || (oldest_high_equal_q && oldest_low_reached_q);
      causes_q <= causes;
      int_status_q         <= (int_status_q & ~status_clear) | causes_q
                            | (causes_t'(drain_reached_q) << CAUSE_DRAIN_REACHED);
      irq <= |(int_status_q & int_enable_q);
    end
  end

endmodule
