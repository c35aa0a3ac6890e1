// ============================================================================
// dmsn_hash.sv : keyed filter hashes of both families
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

    input key_banks_t    regs_hash_key,
    input filter_flags_t bloom_hash_family,

    output logic          hash_bloom_valid,
    output scan_beat_t    hash_bloom_beat,
    output probe_mask_t   hash_bloom_window_valid,
    output probe_hash_t   hash_bloom_hash,
    output class_family_t hash_bloom_family
);

  // Keyed bytes of one window, entry d being K[d] applied to the byte d
  // before the window's last byte. They are registered in place of the
  // increments because they need a sixth of the flops of both families'
  // increments, and they leave stage 1 no deeper than a key product.
  typedef byte_t [MAX_CLASS_LENGTH-1:0] keyed_window_t;
  typedef keyed_window_t [BEAT_BYTES-1:0] keyed_beat_t;
  typedef keyed_beat_t [FAMILIES-1:0] keyed_families_t;
  typedef probe_hash_t [FAMILIES-1:0] family_hash_t;

  // First distance of each class, so that class c adds the distances from
  // the end of class c - 1 up to its own length
  function automatic int class_first(input int index);
    return (index == 0) ? 0 : class_length(index - 1);
  endfunction

  // ==========================================================================
  // Stage 1: keyed bytes and class families
  // ==========================================================================

  keyed_families_t keyed;
  keyed_families_t keyed_s1;
  class_family_t   family;
  class_family_t   family_s1;
  scan_beat_t      beat_s1;
  probe_mask_t     window_valid_s1;
  logic            valid_s1;

  always_comb begin
    for (int bank = 0; bank < FAMILIES; bank++) begin
      for (int position = 0; position < BEAT_BYTES; position++) begin
        for (int distance = 0; distance < MAX_CLASS_LENGTH; distance++) begin
          keyed[bank][position][distance] =
              key_product(regs_hash_key[bank][distance],
                          window_hash_beat.folded[HISTORY_BYTES+position-distance]);
        end
      end
    end
  end

  // A map entry naming no filter leaves its class on family A, and the Bloom
  // array answers no probe for it anyway
  always_comb begin
    for (int index = 0; index < CLASSES; index++) begin
      family[index] = FAMILY_A;
      for (int filter = 0; filter < FILTERS; filter++) begin
        if (window_hash_beat.meta.map[index] == filter_t'(filter)) begin
          family[index] = bloom_hash_family[filter];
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
      keyed_s1        <= keyed;
      family_s1       <= family;
      beat_s1         <= window_hash_beat;
      window_valid_s1 <= window_hash_window_valid;
    end
  end

  // ==========================================================================
  // Stage 2: per-class increments, prefix XOR and family select
  // ==========================================================================

  // Each increment is the XOR of the per-distance products over the distances
  // that class c adds to class c - 1. The class hash is then a prefix XOR of
  // increments, so no product is computed twice.
  family_hash_t increment;
  family_hash_t prefix;
  probe_hash_t  selected;

  always_comb begin
    for (int bank = 0; bank < FAMILIES; bank++) begin
      for (int position = 0; position < BEAT_BYTES; position++) begin
        for (int index = 0; index < CLASSES; index++) begin
          for (int hash = 0; hash < HASHES; hash++) begin
            hash_t sum;
            sum = '0;
            for (
                int distance = class_first(index); distance < class_length(index); distance++
            ) begin
              byte_t keyed_byte;
              keyed_byte = keyed_s1[bank][position][distance];
              for (int bit_index = 0; bit_index < 8; bit_index++) begin
                sum ^= {HASH_BITS{keyed_byte[bit_index]}}
                     & FILTER_MATRIX[hash][distance][bit_index][HASH_BITS-1:0];
              end
            end
            increment[bank][position][index][hash] = sum;
          end
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < FAMILIES; bank++) begin
      for (int position = 0; position < BEAT_BYTES; position++) begin
        for (int hash = 0; hash < HASHES; hash++) begin
          hash_t sum;
          sum = '0;
          for (int index = 0; index < CLASSES; index++) begin
            sum ^= increment[bank][position][index][hash];
            prefix[bank][position][index][hash] = sum;
          end
        end
      end
    end
  end

  always_comb begin
    for (int position = 0; position < BEAT_BYTES; position++) begin
      for (int index = 0; index < CLASSES; index++) begin
        selected[position][index] = family_s1[index]
            ? prefix[FAMILY_B][position][index] : prefix[FAMILY_A][position][index];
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
      hash_bloom_hash         <= selected;
      hash_bloom_family       <= family_s1;
      hash_bloom_beat         <= beat_s1;
      hash_bloom_window_valid <= window_valid_s1;
    end
  end

endmodule
