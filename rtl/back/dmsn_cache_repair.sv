// ============================================================================
// dmsn_cache_repair.sv : parity invalidations and lookup retries
// ============================================================================

module dmsn_cache_repair
  import dmsn_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Up to two repairs a cycle, slot 0 ahead of slot 1
    input logic    [1:0] push,
    input logic    [1:0] push_retry,
    input lookup_t [1:0] push_lookup,

    // Oldest repair
    output logic                          repair_invalidated,
    output logic                          repair_retry,
    output lookup_t                       repair_lookup,
    output logic    [$clog2(DEPTH+1)-1:0] repair_count,
    input  logic                          invalidate_take,
    input  logic                          retry_take
);

  localparam int POINTER_BITS = $clog2(DEPTH);
  localparam int COUNT_BITS = $clog2(DEPTH + 1);

  typedef logic [POINTER_BITS-1:0] pointer_t;

  logic     [     DEPTH-1:0] entry_retry_q;
  lookup_t                   entry_lookup_q[DEPTH];
  pointer_t                  head_q;
  pointer_t                  tail_q;
  logic     [COUNT_BITS-1:0] count_q;
  logic                      invalidated_q;

  logic                      pop;
  pointer_t [           1:0] slot;
  logic     [           1:0] pushed;

  // ==========================================================================
  // Head
  // ==========================================================================

  assign repair_invalidated = invalidated_q;
  assign repair_retry       = entry_retry_q[head_q];
  assign repair_lookup      = entry_lookup_q[head_q];
  assign repair_count       = count_q;

  // An entry without a retry leaves with its invalidation, one with a retry
  // when the retry is taken
  assign pop                = (invalidate_take && !repair_retry) || retry_take;

  // ==========================================================================
  // Pointers
  // ==========================================================================

  assign pushed             = 2'(push[0]) + 2'(push[1]);
  assign slot[0]            = tail_q;
  assign slot[1]            = push[0] ? tail_q + 1'b1 : tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q        <= '0;
      tail_q        <= '0;
      count_q       <= '0;
      invalidated_q <= 1'b0;
    end else begin
      tail_q  <= tail_q + pointer_t'(pushed);
      count_q <= count_q + COUNT_BITS'(pushed) - COUNT_BITS'(pop);
      if (pop) begin
        head_q        <= head_q + 1'b1;
        invalidated_q <= 1'b0;
      end else if (invalidate_take) begin
        invalidated_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Entries
  // ==========================================================================

  always_ff @(posedge clk) begin
    for (int port = 0; port < 2; port++) begin
      if (push[port]) begin
        entry_retry_q[slot[port]]  <= push_retry[port];
        entry_lookup_q[slot[port]] <= push_lookup[port];
      end
    end
  end

endmodule
