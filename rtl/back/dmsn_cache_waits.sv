// ============================================================================
// dmsn_cache_waits.sv : waiting lookups per fill and the replay walk
// ============================================================================

module dmsn_cache_waits
  import dmsn_pkg::*;
#(
    parameter int WAITS = 2 * FILLS,
    parameter int FILL_SLOTS = FILLS
) (
    input logic clk,
    input logic rst_n,

    // Free entries
    output logic [$clog2(WAITS+1)-1:0] wait_free,

    // Lanes of s1 that join a fill, lane 0 first
    input  logic    [1:0]                         lane_join,
    input  logic    [1:0]                         lane_alloc,
    input  logic    [1:0][$clog2(FILL_SLOTS)-1:0] lane_fill,
    input  lookup_t [1:0]                         lane_lookup,
    output logic    [1:0][     $clog2(WAITS)-1:0] lane_wait,

    // Replay walk
    input  logic                             replay_take,
    input  logic    [$clog2(FILL_SLOTS)-1:0] completed_fill,
    input  logic    [                   1:0] merge_start,
    output logic                             walking,
    output logic                             replay_start,
    output logic    [$clog2(FILL_SLOTS)-1:0] replay_fill,
    output logic    [     $clog2(WAITS)-1:0] replay_entry,
    output lookup_t                          replay_lookup,
    output logic                             replay_last,

    // Entry state
    output logic [WAITS-1:0] wait_valid
);

  localparam int WAIT_BITS = $clog2(WAITS);
  localparam int WAIT_COUNT_BITS = $clog2(WAITS + 1);
  localparam int FILL_SLOT_BITS = $clog2(FILL_SLOTS);

  typedef logic [WAIT_BITS-1:0] wait_t;
  typedef logic [FILL_SLOT_BITS-1:0] fill_slot_t;

  logic       [          WAITS-1:0] wait_valid_q;
  lookup_t                          wait_lookup_q[     WAITS];
  wait_t                            wait_next_q  [     WAITS];
  logic       [WAIT_COUNT_BITS-1:0] wait_free_q;
  wait_t                            fill_head_q  [FILL_SLOTS];
  wait_t                            fill_tail_q  [FILL_SLOTS];

  logic                             walking_q;
  fill_slot_t                       walk_fill_q;
  wait_t                            walk_entry_q;

  assign wait_valid = wait_valid_q;
  assign wait_free  = wait_free_q;
  assign walking    = walking_q;

  // ==========================================================================
  // Free entries from both ends of the map
  // ==========================================================================

  wait_t first_free;
  wait_t last_free;

  always_comb begin
    first_free = '0;
    last_free  = '0;
    for (int entry = WAITS - 1; entry >= 0; entry--) begin
      if (!wait_valid_q[entry]) begin
        first_free = wait_t'(entry);
      end
    end
    for (int entry = 0; entry < WAITS; entry++) begin
      if (!wait_valid_q[entry]) begin
        last_free = wait_t'(entry);
      end
    end
  end

  assign lane_wait[0] = first_free;
  assign lane_wait[1] = lane_join[0] ? last_free : first_free;

  // ==========================================================================
  // Replay walk
  // ==========================================================================

  logic tail_reached;
  logic extended;

  assign replay_start = replay_take && !walking_q;
  assign replay_fill = walking_q ? walk_fill_q : completed_fill;
  assign replay_entry = walking_q ? walk_entry_q : fill_head_q[replay_fill];
  assign replay_lookup = wait_lookup_q[replay_entry];
  assign tail_reached = (replay_entry == fill_tail_q[replay_fill]);

  // A lookup that merges onto the fill in the cycle its replay starts is
  // linked behind the tail read here, so the walk goes on to serve it.
  assign extended = replay_start && (merge_start != 2'b00);
  assign replay_last = tail_reached && !extended;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q <= 1'b0;
    end else if (replay_take) begin
      walking_q <= !replay_last;
    end
  end

  always_ff @(posedge clk) begin
    if (replay_take) begin
      walk_fill_q <= replay_fill;
      if (tail_reached && extended) begin
        walk_entry_q <= merge_start[0] ? lane_wait[0] : lane_wait[1];
      end else begin
        walk_entry_q <= wait_next_q[replay_entry];
      end
    end
  end

  // ==========================================================================
  // Entries and links
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= '0;
      wait_free_q  <= WAIT_COUNT_BITS'(WAITS);
    end else begin
      wait_free_q <= wait_free_q
                   - WAIT_COUNT_BITS'(lane_join[0]) - WAIT_COUNT_BITS'(lane_join[1])
                   + WAIT_COUNT_BITS'(replay_take);
      if (replay_take) begin
        wait_valid_q[replay_entry] <= 1'b0;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (lane_join[lane]) begin
          wait_valid_q[lane_wait[lane]] <= 1'b1;
        end
      end
    end
  end

  // A new entry goes to the tail of its fill's list. When both lanes join
  // one fill in a cycle, lane 1 is linked behind lane 0.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (lane_join[lane]) begin
        wait_lookup_q[lane_wait[lane]] <= lane_lookup[lane];
      end
    end
    if (lane_join[0]) begin
      if (lane_alloc[0]) begin
        fill_head_q[lane_fill[0]] <= lane_wait[0];
      end else begin
        wait_next_q[fill_tail_q[lane_fill[0]]] <= lane_wait[0];
      end
      fill_tail_q[lane_fill[0]] <= lane_wait[0];
    end
    if (lane_join[1]) begin
      if (lane_alloc[1]) begin
        fill_head_q[lane_fill[1]] <= lane_wait[1];
      end else if (lane_join[0] && lane_fill[0] == lane_fill[1]) begin
        wait_next_q[lane_wait[0]] <= lane_wait[1];
      end else begin
        wait_next_q[fill_tail_q[lane_fill[1]]] <= lane_wait[1];
      end
      fill_tail_q[lane_fill[1]] <= lane_wait[1];
    end
  end

endmodule
