// ============================================================================
// dmsn_regs_keys_cover.sv : key write cover points
// ============================================================================

module dmsn_regs_keys_cover
  import dmsn_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        write_fire,
    input logic        write_key,
    input logic        write_key_bank,
    input logic        key_write_accept,
    input bank_flags_t bank_in_use
);

  key_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n) write_fire && write_key && !key_write_accept);

  key_write_bank_a :
  cover property (@(posedge clk) disable iff (!rst_n)
    key_write_accept && write_key_bank == FAMILY_A);

  key_write_bank_b :
  cover property (@(posedge clk) disable iff (!rst_n)
    key_write_accept && write_key_bank == FAMILY_B);

  key_write_other_bank_in_use :
  cover property (@(posedge clk) disable iff (!rst_n)
    key_write_accept && bank_in_use[!write_key_bank]);

endmodule

bind dmsn_regs_keys dmsn_regs_keys_cover u_keys_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .write_fire      (write_fire),
    .write_key       (write_key),
    .write_key_bank  (write_key_bank),
    .key_write_accept(key_write_accept),
    .bank_in_use     (bank_in_use)
);
