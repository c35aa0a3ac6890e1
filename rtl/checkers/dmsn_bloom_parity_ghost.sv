// ============================================================================
// dmsn_bloom_parity_ghost.sv : expected filter writes of sets and repairs
// ============================================================================

// The ghost follows each set and repair from its accept, picks the source
// of every segment from the RAM ports (a write to the same word in either
// of the two cycles before the write, the newer first, else a passing
// shadow, A first) and gives the word that must be written. A failing shadow
// is never a source. The filter array's parity checker and the write path's
// checker each hold a copy on the same nets.
module dmsn_bloom_parity_ghost
  import dmsn_pkg::*;
#(
    parameter int WORDS = SEGMENT_BITS / FILTER_WORD_BITS
) (
    input logic clk,
    input logic rst_n,

    // Accepted sets and repairs
    input logic                              set_accept,
    input filter_write_t                     command_bloom_write,
    input logic                              repair_accept,
    input filter_t                           repair_filter,
    input logic          [       HASHES-1:0] repair_segments,
    input logic          [$clog2(WORDS)-1:0] scrub_word,

    // RAM ports
    input logic [FILTERS-1:0][            HASHES-1:0]                         segment_write_enable,
    input logic [ HASHES-1:0][     $clog2(WORDS)-1:0]                         segment_write_address,
    input logic [ HASHES-1:0][FILTER_STORED_BITS-1:0]                         segment_write_data,
    input logic [FILTERS-1:0][            HASHES-1:0][FILTER_STORED_BITS-1:0] shadow_a_read_data,
    input logic [FILTERS-1:0][            HASHES-1:0][FILTER_STORED_BITS-1:0] shadow_b_read_data,

    // Ghost stages
    output logic                                         ghost_valid_s1,
    output logic                                         ghost_repair_s1,
    output filter_t                                      ghost_filter_s1,
    output logic    [HASHES-1:0][     $clog2(WORDS)-1:0] ghost_word_s1,
    output logic    [HASHES-1:0]                         ghost_mask_s1,
    output logic                                         ghost_valid_s2,
    output logic                                         ghost_repair_s2,
    output filter_t                                      ghost_filter_s2,
    output logic    [HASHES-1:0][     $clog2(WORDS)-1:0] ghost_word_s2,
    output logic    [HASHES-1:0]                         ghost_mask_s2,
    output logic    [HASHES-1:0]                         ghost_lost_s2,
    output logic    [HASHES-1:0][FILTER_STORED_BITS-1:0] ghost_data_s2,
    output logic    [HASHES-1:0]                         ghost_from_a_s2,
    output logic    [HASHES-1:0]                         ghost_from_b_s2,
    output logic                                         ghost_set_lost,
    output logic    [HASHES-1:0]                         ghost_written
);

  localparam int WORD_ADDRESS_BITS = $clog2(WORDS);
  localparam int OFFSET_BITS = $clog2(FILTER_WORD_BITS);

  typedef logic [FILTER_WORD_BITS-1:0] data_t;
  typedef logic [FILTER_STORED_BITS-1:0] word_t;
  typedef logic [WORD_ADDRESS_BITS-1:0] word_address_t;
  typedef logic [OFFSET_BITS-1:0] offset_t;

  // ==========================================================================
  // Accept stage
  // ==========================================================================

  offset_t [HASHES-1:0] ghost_offset_s1;

  logic [FILTERS-1:0][HASHES-1:0] write_enable_q;
  word_address_t [HASHES-1:0] write_address_q;
  word_t [HASHES-1:0] write_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghost_valid_s1 <= 1'b0;
      ghost_valid_s2 <= 1'b0;
      write_enable_q <= '0;
    end else begin
      ghost_valid_s1 <= set_accept || repair_accept;
      ghost_valid_s2 <= ghost_valid_s1;
      write_enable_q <= segment_write_enable;
    end
  end

  always_ff @(posedge clk) begin
    write_address_q <= segment_write_address;
    write_data_q    <= segment_write_data;
    if (set_accept) begin
      ghost_repair_s1 <= 1'b0;
      ghost_filter_s1 <= command_bloom_write.filter;
      ghost_mask_s1   <= '1;
      for (int segment = 0; segment < HASHES; segment++) begin
        ghost_word_s1[segment]   <= command_bloom_write.index[segment][HASH_BITS-1:OFFSET_BITS];
        ghost_offset_s1[segment] <= command_bloom_write.index[segment][OFFSET_BITS-1:0];
      end
    end else begin
      ghost_repair_s1 <= 1'b1;
      ghost_filter_s1 <= repair_filter;
      ghost_mask_s1   <= repair_segments;
      for (int segment = 0; segment < HASHES; segment++) begin
        ghost_word_s1[segment]   <= scrub_word;
        ghost_offset_s1[segment] <= '0;
      end
    end
  end

  // ==========================================================================
  // Source of every segment
  // ==========================================================================

  word_t [HASHES-1:0] ghost_data;
  logic  [HASHES-1:0] ghost_lost;
  logic  [HASHES-1:0] ghost_from_a;
  logic  [HASHES-1:0] ghost_from_b;

  always_comb begin
    for (int segment = 0; segment < HASHES; segment++) begin
      word_t shadow_a;
      word_t shadow_b;
      data_t source;
      shadow_a = shadow_a_read_data[ghost_filter_s1][segment];
      shadow_b = shadow_b_read_data[ghost_filter_s1][segment];
      ghost_from_a[segment] = 1'b0;
      ghost_from_b[segment] = 1'b0;
      ghost_lost[segment] = 1'b0;
      if (segment_write_enable[ghost_filter_s1][segment]
          && segment_write_address[segment] == ghost_word_s1[segment]) begin
        source = segment_write_data[segment][FILTER_WORD_BITS-1:0];
      end else if (write_enable_q[ghost_filter_s1][segment]
                   && write_address_q[segment] == ghost_word_s1[segment]) begin
        source = write_data_q[segment][FILTER_WORD_BITS-1:0];
      end else if (!(^shadow_a)) begin
        source = shadow_a[FILTER_WORD_BITS-1:0];
        ghost_from_a[segment] = 1'b1;
      end else if (!(^shadow_b)) begin
        source = shadow_b[FILTER_WORD_BITS-1:0];
        ghost_from_b[segment] = 1'b1;
      end else begin
        source = '0;
        ghost_lost[segment] = ghost_mask_s1[segment];
      end
      if (!ghost_repair_s1) begin
        source |= data_t'(1) << ghost_offset_s1[segment];
      end
      ghost_data[segment] = {^source, source};
    end
  end

  always_ff @(posedge clk) begin
    ghost_repair_s2 <= ghost_repair_s1;
    ghost_filter_s2 <= ghost_filter_s1;
    ghost_word_s2   <= ghost_word_s1;
    ghost_mask_s2   <= ghost_mask_s1;
    ghost_data_s2   <= ghost_data;
    ghost_lost_s2   <= ghost_lost;
    ghost_from_a_s2 <= ghost_from_a;
    ghost_from_b_s2 <= ghost_from_b;
  end

  // ==========================================================================
  // Write stage
  // ==========================================================================

  always_comb begin
    ghost_set_lost = ghost_valid_s2 && !ghost_repair_s2 && (ghost_lost_s2 != '0);
    for (int segment = 0; segment < HASHES; segment++) begin
      ghost_written[segment] = ghost_valid_s2 && ghost_mask_s2[segment]
                             && !ghost_lost_s2[segment] && !ghost_set_lost;
    end
  end

endmodule
