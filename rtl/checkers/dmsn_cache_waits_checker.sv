// ============================================================================
// dmsn_cache_waits_checker.sv : waiting pool heads, tails and links
// ============================================================================

module dmsn_cache_waits_checker #(
    parameter int WAITS      = 16,
    parameter int FILL_SLOTS = 8
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic [                   1:0]                         lane_alloc,
    input logic [                   1:0][$clog2(FILL_SLOTS)-1:0] lane_fill,
    input logic                                                  replay_take,
    input logic                                                  replay_last,
    input logic [$clog2(FILL_SLOTS)-1:0]                         replay_fill,
    input logic [             WAITS-1:0]                         wait_valid,
    input logic [     $clog2(WAITS)-1:0]                         wait_next  [     WAITS],
    input logic [     $clog2(WAITS)-1:0]                         fill_head  [FILL_SLOTS],
    input logic [     $clog2(WAITS)-1:0]                         fill_tail  [FILL_SLOTS]
);

  // Fill entries in use, the same copy that the fill checker holds against
  // the fill tables
  logic [FILL_SLOTS-1:0] fills_valid;

  dmsn_cache_live_fills #(
      .FILL_SLOTS(FILL_SLOTS)
  ) u_live_fills (
      .clk        (clk),
      .rst_n      (rst_n),
      .lane_alloc (lane_alloc),
      .lane_fill  (lane_fill),
      .replay_take(replay_take),
      .replay_last(replay_last),
      .replay_fill(replay_fill),
      .live       (fills_valid)
  );

  // ==========================================================================
  // Waiting pool indices
  // ==========================================================================

  // The pool is not a power of two in every build (160 entries in the large
  // one), so an index of its width can name an entry past the end. Heads and
  // tails are checked for valid fills only, and links for entries that are
  // not a tail, because the flops behind them are never reset.
  logic [     WAITS-1:0] wait_tail;
  logic [     WAITS-1:0] link_in_pool;
  logic [FILL_SLOTS-1:0] ends_in_pool;

  always_comb begin
    wait_tail = '0;
    for (int slot = 0; slot < FILL_SLOTS; slot++) begin
      ends_in_pool[slot] = int'(fill_head[slot]) < WAITS && int'(fill_tail[slot]) < WAITS;
      if (fills_valid[slot] && int'(fill_tail[slot]) < WAITS) begin
        wait_tail[fill_tail[slot]] = 1'b1;
      end
    end
    for (int entry = 0; entry < WAITS; entry++) begin
      link_in_pool[entry] = int'(wait_next[entry]) < WAITS;
    end
  end

  wait_ends_in_pool :
  assert property (@(posedge clk) disable iff (!rst_n) (fills_valid & ~ends_in_pool) == '0);

  wait_links_in_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wait_valid & ~wait_tail & ~link_in_pool) == '0);

endmodule

bind dmsn_cache_waits dmsn_cache_waits_checker #(
    .WAITS     (WAITS),
    .FILL_SLOTS(FILL_SLOTS)
) u_cache_waits_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .lane_alloc (lane_alloc),
    .lane_fill  (lane_fill),
    .replay_take(replay_take),
    .replay_last(replay_last),
    .replay_fill(replay_fill),
    .wait_valid (wait_valid),
    .wait_next  (wait_next_q),
    .fill_head  (fill_head_q),
    .fill_tail  (fill_tail_q)
);
