// ============================================================================
// dmsn_regs_keys.sv : hash key banks and their write refusal
// ============================================================================

module dmsn_regs_keys
  import dmsn_pkg::*;
  import dmsn_regs_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               write_fire,
    input  logic                               write_key,
    input  logic          [AXIL_ADDR_BITS-1:0] write_address_q,
    input  word_t                              write_data_q,
    input  logic          [               3:0] write_strobe_q,
    input  bank_flags_t                        command_regs_key_claim,
    input  filter_flags_t                      bloom_regs_family,
    input  filter_flags_t                      bloom_regs_holds,
    output key_banks_t                         regs_key,
    output logic                               regs_command_key_flush,
    output logic          [      FAMILIES-1:0] bank_in_use,
    output logic                               key_write_refused
);

  typedef logic [KEY_TRIANGLE_BITS-1:0] triangle_t;
  typedef triangle_t [FAMILIES-1:0][DISTANCES-1:0] triangles_t;
  typedef logic [$clog2(DISTANCES)-1:0] distance_t;

  localparam key_matrix_t KEY_IDENTITY = key_matrix_t'(64'h8040_2010_0804_0201);

  // K = L U over GF(2), both triangles with a unit diagonal
  function automatic key_matrix_t key_matrix(input triangle_t lower, input triangle_t upper);
    key_matrix_t lower_rows;
    key_matrix_t upper_columns;
    key_matrix_t result;
    lower_rows    = KEY_IDENTITY;
    upper_columns = KEY_IDENTITY;
    for (int r = 1; r < 8; r++) begin
      for (int c = 0; c < r; c++) begin
        lower_rows[r][c]    = lower[r*(r-1)/2+c];
        upper_columns[r][c] = upper[r*(r-1)/2+c];
      end
    end
    for (int r = 0; r < 8; r++) begin
      for (int c = 0; c < 8; c++) begin
        result[r][c] = ^(lower_rows[r] & upper_columns[c]);
      end
    end
    return result;
  endfunction

  triangles_t  key_lower_q;
  triangles_t  key_upper_q;
  key_banks_t  key_q;
  logic        key_flush_q;
  logic        key_write_accept;
  logic        write_key_bank;
  distance_t   write_key_distance;
  logic        write_key_upper;
  triangle_t   write_key_stored;
  triangle_t   write_key_merged;
  triangle_t   key_lower_next;
  triangle_t   key_upper_next;
  key_matrix_t key_matrix_next;

  assign write_key_bank = write_address_q[KEY_BANK_BIT];
  assign write_key_distance = write_address_q[KEY_DISTANCE_LSB+:$bits(distance_t)];
  assign write_key_upper = write_address_q[KEY_UPPER_BIT];

  // A key write to a bank in use is refused
  assign bank_in_use[FAMILY_A] = |(bloom_regs_holds & ~bloom_regs_family)
                              || command_regs_key_claim[FAMILY_A];
  assign bank_in_use[FAMILY_B] = |(bloom_regs_holds & bloom_regs_family)
                              || command_regs_key_claim[FAMILY_B];
  assign key_write_refused = write_key && bank_in_use[write_key_bank];
  assign key_write_accept = write_fire && write_key && !key_write_refused;

  // Strobes merge into the stored triangle, and the matrix is formed from the
  // merged word and the other triangle of the same distance
  always_comb begin
    key_lower_next   = key_lower_q[write_key_bank][write_key_distance];
    key_upper_next   = key_upper_q[write_key_bank][write_key_distance];
    write_key_stored = write_key_upper ? key_upper_next : key_lower_next;
    write_key_merged = triangle_t'(merge(word_t'(write_key_stored), write_data_q, write_strobe_q));
    if (write_key_upper) begin
      key_upper_next = write_key_merged;
    end else begin
      key_lower_next = write_key_merged;
    end
    key_matrix_next = key_matrix(key_lower_next, key_upper_next);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_lower_q <= '0;
      key_upper_q <= '0;
      key_q       <= key_banks_t'({FAMILIES * DISTANCES{KEY_IDENTITY}});
      key_flush_q <= 1'b0;
    end else begin
      key_flush_q <= key_write_accept;
      if (key_write_accept) begin
        key_lower_q[write_key_bank][write_key_distance] <= key_lower_next;
        key_upper_q[write_key_bank][write_key_distance] <= key_upper_next;
        key_q[write_key_bank][write_key_distance]       <= key_matrix_next;
      end
    end
  end

  assign regs_key               = key_q;
  assign regs_command_key_flush = key_flush_q;

endmodule
