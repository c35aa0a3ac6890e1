// ============================================================================
// dmsn_police_count.sv : dropped hit and policed packet counts
// ============================================================================

module dmsn_police_count
  import dmsn_pkg::*;
#(
    parameter int HIT_BITS   = BEAT_BYTES * CLASSES,
    parameter int COUNT_BITS = $clog2(HIT_BITS + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            drop_valid,
    input  group_t                          drop_group,
    input  logic           [  HIT_BITS-1:0] drop_mask,
    input  logic                            skip_valid,
    input  group_t                          skip_group,
    input  logic           [COUNT_BITS-1:0] skip_count,
    input  logic                            policed,
    output counter_steps_t                  police_counts
);

  localparam int CHUNK_BITS = (HIT_BITS < 16) ? HIT_BITS : 16;
  localparam int CHUNKS = HIT_BITS / CHUNK_BITS;
  localparam int CHUNK_COUNT_BITS = $clog2(CHUNK_BITS + 1);

  if (HIT_BITS % CHUNK_BITS != 0) begin : g_chunk_check
    $error("hit bits must fill whole 16-bit chunks");
  end

  if (HIT_BITS >= (1 << COUNT_STEP_BITS)) begin : g_step_check
    $error("a counter step must hold the hits of a whole beat");
  end

  typedef logic [CHUNK_COUNT_BITS-1:0] chunk_count_t;
  typedef logic [COUNT_STEP_BITS-1:0] step_t;

  // ==========================================================================
  // Stage 1: dropped mask
  // ==========================================================================

  // A skipped beat brings its count and takes the cycle alone, so the count
  // rides beside the mask to the last stage
  logic                    skip_valid_q;
  group_t                  skip_group_q;
  logic   [COUNT_BITS-1:0] skip_count_q;
  logic                    skip_chunk_valid_q;
  group_t                  skip_chunk_group_q;
  logic   [COUNT_BITS-1:0] skip_chunk_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_valid_q       <= 1'b0;
      skip_chunk_valid_q <= 1'b0;
    end else begin
      skip_valid_q       <= skip_valid;
      skip_chunk_valid_q <= skip_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (skip_valid) begin
      skip_group_q <= skip_group;
      skip_count_q <= skip_count;
    end
    if (skip_valid_q) begin
      skip_chunk_group_q <= skip_group_q;
      skip_chunk_count_q <= skip_count_q;
    end
  end

  logic                  drop_valid_q;
  group_t                drop_group_q;
  logic   [HIT_BITS-1:0] drop_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_q <= 1'b0;
    end else begin
      drop_valid_q <= drop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (drop_valid) begin
      drop_group_q <= drop_group;
      drop_mask_q  <= drop_mask;
    end
  end

  // ==========================================================================
  // Stage 2: chunk counts
  // ==========================================================================

  logic                      chunk_valid_q;
  group_t                    chunk_group_q;
  chunk_count_t [CHUNKS-1:0] chunk_count;
  chunk_count_t [CHUNKS-1:0] chunk_count_q;

  always_comb begin
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      chunk_count[chunk] = '0;
      for (int index = 0; index < CHUNK_BITS; index++) begin
        chunk_count[chunk] += chunk_count_t'(drop_mask_q[chunk*CHUNK_BITS+index]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_valid_q <= 1'b0;
    end else begin
      chunk_valid_q <= drop_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (drop_valid_q) begin
      chunk_group_q <= drop_group_q;
      chunk_count_q <= chunk_count;
    end
  end

  // ==========================================================================
  // Stage 3: beat count and counter steps
  // ==========================================================================

  step_t  dropped;
  step_t  dropped_q;
  group_t dropped_group_q;
  logic   policed_q;

  always_comb begin
    dropped = '0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      dropped += step_t'(chunk_count_q[chunk]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q       <= '0;
      dropped_group_q <= '0;
      policed_q       <= 1'b0;
    end else begin
      dropped_q <= chunk_valid_q ? dropped : skip_chunk_valid_q ? step_t'(skip_chunk_count_q) : '0;
      dropped_group_q <= chunk_valid_q ? chunk_group_q : skip_chunk_group_q;
      policed_q <= policed;
    end
  end

  always_comb begin
    police_counts = '0;
    police_counts[COUNT_POLICED_PACKETS] = step_t'(policed_q);
    for (int group = 0; group < GROUPS; group++) begin
      if (dropped_group_q == group_t'(group)) begin
        police_counts[int'(COUNT_DROPPED_0)+group] = dropped_q;
      end
    end
  end

endmodule
