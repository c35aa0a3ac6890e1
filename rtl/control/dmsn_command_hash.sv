// ============================================================================
// dmsn_command_hash.sv : descriptor filter and bucket hashes
// ============================================================================

module dmsn_command_hash
  import dmsn_pkg::*;
  import dmsn_hash_pkg::*;
  import dmsn_command_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               flush,
    input  key_banks_t                         regs_hash_key,
    input  logic                               fetch_hash_valid,
    input  descriptor_fields_t                 fetch_hash_fields,
    input  byte_t              [KEY_BYTES-1:0] fetch_hash_key,
    output logic                               hash_buffer_valid,
    output descriptor_t                        hash_buffer_descriptor
);

  localparam int GROUP_DISTANCES = 4;
  localparam int PARTIALS = (KEY_BYTES + GROUP_DISTANCES - 1) / GROUP_DISTANCES;

  typedef logic [BUCKET_HASH_BITS-1:0] bucket_hash_t;
  typedef logic [WINDOW_HASH_BITS-1:0] window_hash_t;

  // ==========================================================================
  // Stage 1: fold and trim the key to its class length
  // ==========================================================================

  logic                               valid_s1;
  descriptor_fields_t                 fields_s1;
  byte_t              [KEY_BYTES-1:0] folded_s1;
  byte_t              [KEY_BYTES-1:0] exact_s1;
  row_t                               row_index_s1;
  row_t                               head_index_s1;
  byte_t              [KEY_BYTES-1:0] folded_d;
  byte_t              [KEY_BYTES-1:0] exact_d;
  int                                 key_length;

  always_comb begin
    key_length = class_length(int'(fetch_hash_fields.class_index));
    for (int d = 0; d < KEY_BYTES; d++) begin
      if (d < key_length) begin
        exact_d[d] = fetch_hash_key[d];
      end else begin
        exact_d[d] = '0;
      end
      folded_d[d] = exact_d[d];
      if (exact_d[d] >= 8'h41 && exact_d[d] <= 8'h5a) begin
        folded_d[d][5] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= fetch_hash_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_hash_valid) begin
      fields_s1     <= fetch_hash_fields;
      folded_s1     <= folded_d;
      exact_s1      <= exact_d;
      row_index_s1  <= row_t'(BUCKETS) + row_t'(fetch_hash_fields.row);
      head_index_s1 <= row_t'(BUCKETS) + row_t'(fetch_hash_fields.head);
    end
  end

  // ==========================================================================
  // Stage 2: keyed bytes of both banks, partial sums over groups of distances
  // ==========================================================================

  // The key is read here, so a descriptor in stage 1 or 2 when the key
  // changes still carries the old key's hashes. The key flush empties both
  // stages for that reason.

  logic                                                         valid_s2;
  descriptor_fields_t                                           fields_s2;
  row_t                                                         row_index_s2;
  row_t                                                         head_index_s2;
  window_hash_t       [FAMILIES-1:0][ PARTIALS-1:0][HASHES-1:0] filter_partial_s2;
  bucket_hash_t       [PARTIALS-1:0]                            folded_partial_s2;
  bucket_hash_t       [PARTIALS-1:0]                            exact_partial_s2;
  byte_t              [FAMILIES-1:0][KEY_BYTES-1:0]             keyed_d;
  window_hash_t       [FAMILIES-1:0][ PARTIALS-1:0][HASHES-1:0] filter_partial_d;
  bucket_hash_t       [PARTIALS-1:0]                            folded_partial_d;
  bucket_hash_t       [PARTIALS-1:0]                            exact_partial_d;

  always_comb begin
    for (int f = 0; f < FAMILIES; f++) begin
      for (int d = 0; d < KEY_BYTES; d++) begin
        keyed_d[f][d] = key_product(regs_hash_key[f][d], folded_s1[d]);
      end
    end
  end

  always_comb begin
    for (int g = 0; g < PARTIALS; g++) begin
      folded_partial_d[g] = '0;
      exact_partial_d[g]  = '0;
      for (int f = 0; f < FAMILIES; f++) begin
        for (int j = 0; j < HASHES; j++) begin
          filter_partial_d[f][g][j] = '0;
        end
      end
      for (int d = g * GROUP_DISTANCES; d < (g + 1) * GROUP_DISTANCES && d < KEY_BYTES; d++) begin
        for (int b = 0; b < 8; b++) begin
          if (folded_s1[d][b]) begin
            folded_partial_d[g] ^= BUCKET_MATRIX[d][b];
          end
          if (exact_s1[d][b]) begin
            exact_partial_d[g] ^= BUCKET_MATRIX[d][b];
          end
          for (int f = 0; f < FAMILIES; f++) begin
            if (keyed_d[f][d][b]) begin
              for (int j = 0; j < HASHES; j++) begin
                filter_partial_d[f][g][j] ^= FILTER_MATRIX[j][d][b];
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1 && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      fields_s2         <= fields_s1;
      row_index_s2      <= row_index_s1;
      head_index_s2     <= head_index_s1;
      filter_partial_s2 <= filter_partial_d;
      folded_partial_s2 <= folded_partial_d;
      exact_partial_s2  <= exact_partial_d;
    end
  end

  // ==========================================================================
  // Combine, add the class constant, take the fields
  // ==========================================================================

  descriptor_t                             descriptor_d;
  window_hash_t [FAMILIES-1:0][HASHES-1:0] filter_sum;
  bucket_hash_t                            folded_sum;
  bucket_hash_t                            exact_sum;

  always_comb begin
    folded_sum = CLASS_CONSTANT[fields_s2.class_index[CLASS_BITS-1:0]];
    exact_sum  = CLASS_CONSTANT[fields_s2.class_index[CLASS_BITS-1:0]];
    filter_sum = '0;
    for (int g = 0; g < PARTIALS; g++) begin
      folded_sum ^= folded_partial_s2[g];
      exact_sum ^= exact_partial_s2[g];
      for (int f = 0; f < FAMILIES; f++) begin
        for (int j = 0; j < HASHES; j++) begin
          filter_sum[f][j] ^= filter_partial_s2[f][g][j];
        end
      end
    end

    descriptor_d.fields = fields_s2;
    for (int f = 0; f < FAMILIES; f++) begin
      for (int j = 0; j < HASHES; j++) begin
        descriptor_d.filter_index[f][j] = filter_sum[f][j][HASH_BITS-1:0];
      end
    end
    descriptor_d.bucket     = folded_sum[BUCKET_BITS-1:0];
    descriptor_d.fp_folded  = folded_sum[BUCKET_HASH_BITS-1-:FP_BITS];
    descriptor_d.fp_exact   = exact_sum[BUCKET_HASH_BITS-1-:FP_BITS];
    descriptor_d.row_index  = row_index_s2;
    descriptor_d.head_index = head_index_s2;
  end

  // The buffer write is the register after this stage
  assign hash_buffer_valid      = valid_s2 && !flush;
  assign hash_buffer_descriptor = descriptor_d;

  // Distances beyond the longest class are never used
  wire key_unused;
  assign key_unused = ^regs_hash_key;

endmodule
