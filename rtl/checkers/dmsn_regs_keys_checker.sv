// ============================================================================
// dmsn_regs_keys_checker.sv : key bank write and product assertions
// ============================================================================

module dmsn_regs_keys_checker
  import dmsn_pkg::*;
#(
    parameter type triangles_t = logic [FAMILIES-1:0][DISTANCES-1:0][KEY_TRIANGLE_BITS-1:0]
) (
    input logic          clk,
    input logic          rst_n,
    input key_banks_t    regs_key,
    input logic          regs_command_key_flush,
    input bank_flags_t   command_regs_key_claim,
    input filter_flags_t bloom_regs_family,
    input filter_flags_t bloom_regs_holds,
    input logic          write_fire,
    input logic          write_key,
    input logic          write_key_bank,
    input logic          key_write_accept,
    input triangles_t    key_lower_q,
    input triangles_t    key_upper_q
);

  typedef logic [KEY_TRIANGLE_BITS-1:0] triangle_t;

  bank_flags_t                                               bank_in_use;
  key_banks_t                                                key_expected;
  logic        [$bits(key_banks_t)+2*$bits(triangles_t)-1:0] key_state;
  logic                                                      key_write;
  logic                                                      key_refused;

  assign key_state   = {regs_key, key_lower_q, key_upper_q};
  assign key_write   = write_fire && write_key;
  assign key_refused = key_write && bank_in_use[write_key_bank];

  always_comb begin
    bank_in_use = command_regs_key_claim;
    for (int f = 0; f < FILTERS; f++) begin
      if (bloom_regs_holds[f]) begin
        bank_in_use[bloom_regs_family[f]] = 1'b1;
      end
    end
  end

  // Row r of L U is the XOR of the rows of U that row r of L selects
  always_comb begin
    for (int b = 0; b < FAMILIES; b++) begin
      for (int d = 0; d < DISTANCES; d++) begin
        for (int r = 0; r < 8; r++) begin
          key_expected[b][d][r] = upper_row(key_upper_q[b][d], r);
          for (int k = 0; k < r; k++) begin
            if (key_lower_q[b][d][r*(r-1)/2+k]) begin
              key_expected[b][d][r] ^= upper_row(key_upper_q[b][d], k);
            end
          end
        end
      end
    end
  end

  function automatic byte_t upper_row(input triangle_t upper, input int row);
    byte_t result;
    result = byte_t'(1) << row;
    for (int c = row + 1; c < 8; c++) begin
      result[c] = upper[c*(c-1)/2+row];
    end
    return result;
  endfunction

  key_write_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    key_write_accept |-> key_write && !key_refused);

  key_write_free_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
    key_write && !key_refused |-> key_write_accept);

  key_write_refused_kept :
  assert property (@(posedge clk) disable iff (!rst_n) key_refused |=> $stable(key_state));

  key_changes_only_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) !key_write_accept |=> $stable(key_state));

  key_is_product :
  assert property (@(posedge clk) disable iff (!rst_n) regs_key == key_expected);

  key_flush_follows_write :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 regs_command_key_flush == $past(
      key_write_accept
  ));

endmodule

bind dmsn_regs_keys dmsn_regs_keys_checker u_keys_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .regs_key              (regs_key),
    .regs_command_key_flush(regs_command_key_flush),
    .command_regs_key_claim(command_regs_key_claim),
    .bloom_regs_family     (bloom_regs_family),
    .bloom_regs_holds      (bloom_regs_holds),
    .write_fire            (write_fire),
    .write_key             (write_key),
    .write_key_bank        (write_key_bank),
    .key_write_accept      (key_write_accept),
    .key_lower_q           (key_lower_q),
    .key_upper_q           (key_upper_q)
);
