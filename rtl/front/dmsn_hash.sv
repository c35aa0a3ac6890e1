// ============================================================================
// dmsn_hash.sv : filter H3 hashes for every window of a beat
// ============================================================================

module dmsn_hash
  import dmsn_pkg::*;
  import dmsn_hash_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        window_hash_valid,
    input scan_beat_t  window_hash_beat,
    input probe_mask_t window_hash_window_valid,

    output logic        hash_bloom_valid,
    output scan_beat_t  hash_bloom_beat,
    output probe_mask_t hash_bloom_window_valid,
    output probe_hash_t hash_bloom_hash
);

  // First distance of each class, so that class c adds the distances from
  // the end of class c - 1 up to its own length
  function automatic int class_first(input int index);
    return (index == 0) ? 0 : class_length(index - 1);
  endfunction

  // ==========================================================================
  // Stage 1: per-class increments
  // ==========================================================================

  // Each increment is the XOR of the per-distance products over the distances
  // that class c adds to class c - 1. The class hash is then a prefix XOR of
  // increments, so no product is computed twice.
  probe_hash_t increment;
  probe_hash_t increment_s1;
  scan_beat_t  beat_s1;
  probe_mask_t window_valid_s1;
  logic        valid_s1;

  always_comb begin
    for (int position = 0; position < BEAT_BYTES; position++) begin
      for (int index = 0; index < CLASSES; index++) begin
        for (int hash = 0; hash < HASHES; hash++) begin
          hash_t sum;
          sum = '0;
          for (int distance = class_first(index); distance < class_length(index); distance++) begin
            byte_t window_byte;
            window_byte = window_hash_beat.folded[HISTORY_BYTES+position-distance];
            for (int bit_index = 0; bit_index < 8; bit_index++) begin
              sum ^= {HASH_BITS{window_byte[bit_index]}}
                   & FILTER_MATRIX[hash][distance][bit_index][HASH_BITS-1:0];
            end
          end
          increment[position][index][hash] = sum;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= window_hash_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (window_hash_valid) begin
      increment_s1    <= increment;
      beat_s1         <= window_hash_beat;
      window_valid_s1 <= window_hash_window_valid;
    end
  end

  // ==========================================================================
  // Stage 2: prefix XOR across classes
  // ==========================================================================

  probe_hash_t prefix;

  always_comb begin
    for (int position = 0; position < BEAT_BYTES; position++) begin
      for (int hash = 0; hash < HASHES; hash++) begin
        hash_t sum;
        sum = '0;
        for (int index = 0; index < CLASSES; index++) begin
          sum ^= increment_s1[position][index][hash];
          prefix[position][index][hash] = sum;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_bloom_valid <= 1'b0;
    end else begin
      hash_bloom_valid <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      hash_bloom_hash         <= prefix;
      hash_bloom_beat         <= beat_s1;
      hash_bloom_window_valid <= window_valid_s1;
    end
  end

endmodule
