// ============================================================================
// dmsn_reassembly_free_list_checker.sv : free index list count
// ============================================================================

module dmsn_reassembly_free_list_checker #(
    parameter int COUNT = 64
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   take,
    input logic                   give_valid,
    input logic [$clog2(COUNT):0] fresh_q,
    input logic [$clog2(COUNT):0] stored_q,
    input logic                   head_present
);

  typedef logic [$clog2(COUNT):0] count_t;

  localparam count_t ALL = count_t'(COUNT);

  // Indexes handed out and not yet given back. The reassembly checker holds
  // its lines and descriptors in use against the same sums.
  count_t handed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed_q <= '0;
    end else begin
      handed_q <= handed_q + count_t'(take) - count_t'(give_valid);
    end
  end

  // What the list can still hand out equals what is not handed out
  list_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    ALL - fresh_q + stored_q + count_t'(head_present) == ALL - handed_q);

endmodule

bind dmsn_reassembly_free_list dmsn_reassembly_free_list_checker #(
    .COUNT(COUNT)
) u_reassembly_free_list_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .take        (take),
    .give_valid  (give_valid),
    .fresh_q     (fresh_q),
    .stored_q    (stored_q),
    .head_present(head_present)
);
