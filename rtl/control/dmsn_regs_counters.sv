// ============================================================================
// dmsn_regs_counters.sv : 64-bit event counters and their snapshot
// ============================================================================

module dmsn_regs_counters
  import dmsn_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  counter_steps_t                                    counts,
    input  logic                                              regs_counters_snapshot,
    output logic           [int'(COUNTERS)-1:0][GEN_BITS-1:0] counters_regs_snapshot
);

  localparam int WORD_BITS = 32;

  counter_steps_t counts_q;
  logic           snapshot_high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts_q        <= '0;
      snapshot_high_q <= 1'b0;
    end else begin
      counts_q        <= counts;
      snapshot_high_q <= regs_counters_snapshot;
    end
  end

  // The high word takes the low word's carry one cycle later, so the value at
  // any cycle is the low word then and the high word one cycle after. The
  // snapshot copies them in that order.
  for (genvar n = 0; n < COUNTERS; n++) begin : g_counter
    logic [WORD_BITS-1:0] low_q;
    logic [WORD_BITS-1:0] high_q;
    logic                 carry_q;
    logic [WORD_BITS-1:0] snapshot_low_q;
    logic [WORD_BITS-1:0] snapshot_high_word_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        low_q   <= '0;
        high_q  <= '0;
        carry_q <= 1'b0;
      end else begin
        {carry_q, low_q} <= {1'b0, low_q} + (WORD_BITS + 1)'(counts_q[n]);
        high_q <= high_q + WORD_BITS'(carry_q);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        snapshot_low_q       <= '0;
        snapshot_high_word_q <= '0;
      end else begin
        if (regs_counters_snapshot) begin
          snapshot_low_q <= low_q;
        end
        if (snapshot_high_q) begin
          snapshot_high_word_q <= high_q;
        end
      end
    end

    assign counters_regs_snapshot[n] = {snapshot_high_word_q, snapshot_low_q};
  end

endmodule
