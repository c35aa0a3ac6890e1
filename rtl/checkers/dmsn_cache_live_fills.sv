// ============================================================================
// dmsn_cache_live_fills.sv : fill entries in use, from allocations and replays
// ============================================================================

// An entry is taken at its allocation and given back in the cycle after the
// replay of its last waiter, as the fill tables do, so that two checkers on
// the same nets see the same entries.
module dmsn_cache_live_fills #(
    parameter int FILL_SLOTS = 8
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic [                   1:0]                         lane_alloc,
    input  logic [                   1:0][$clog2(FILL_SLOTS)-1:0] lane_fill,
    input  logic                                                  replay_take,
    input  logic                                                  replay_last,
    input  logic [$clog2(FILL_SLOTS)-1:0]                         replay_fill,
    output logic [        FILL_SLOTS-1:0]                         live
);

  logic [        FILL_SLOTS-1:0] live_q;
  logic                          release_q;
  logic [$clog2(FILL_SLOTS)-1:0] release_fill_q;

  assign live = live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q    <= '0;
      release_q <= 1'b0;
    end else begin
      release_q <= replay_take && replay_last;
      for (int lane = 0; lane < 2; lane++) begin
        if (lane_alloc[lane]) begin
          live_q[lane_fill[lane]] <= 1'b1;
        end
      end
      if (release_q) begin
        live_q[release_fill_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (replay_take) begin
      release_fill_q <= replay_fill;
    end
  end

endmodule
