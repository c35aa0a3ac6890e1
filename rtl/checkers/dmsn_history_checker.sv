// ============================================================================
// dmsn_history_checker.sv : history buffer assertions
// ============================================================================

module dmsn_history_checker
  import dmsn_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        ingress_history_tail_valid,
    input line_t                       ingress_history_tail_line,
    input logic                        ingress_history_write_valid,
    input line_t                       ingress_history_write_line,
    input logic  [BEAT_INDEX_BITS-1:0] ingress_history_write_beat,
    input logic                        ingress_history_start_valid,
    input tag_t                        ingress_history_start_tag,
    input logic                        ingress_history_end_valid,
    input tag_t                        ingress_history_end_tag,
    input logic                        held_valid,
    input logic                        held_parity,
    input logic  [BEAT_INDEX_BITS-1:0] held_beat
);

  // ==========================================================================
  // Bank writes
  // ==========================================================================

  // The held beat has one cycle to drain, so a tail line must not cover it
  // and the incoming beat must take another bank.
  held_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_valid && ingress_history_tail_valid
    |-> held_parity != ingress_history_tail_line[0]);

  held_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_valid && ingress_history_write_valid
    |-> {held_parity, held_beat}
        != {ingress_history_write_line[0], ingress_history_write_beat});

  tail_and_beat_lines_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_history_tail_valid && ingress_history_write_valid
    |-> ingress_history_tail_line != ingress_history_write_line);

  // ==========================================================================
  // Packet table
  // ==========================================================================

  // A tag is open from its start to its end, and only a one-beat packet
  // starts and ends in the same cycle
  logic [TAGS-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (ingress_history_end_valid && (ingress_history_end_tag == tag_t'(tag))) begin
          open_q[tag] <= 1'b0;
        end else if (ingress_history_start_valid
                     && (ingress_history_start_tag == tag_t'(tag))) begin
          open_q[tag] <= 1'b1;
        end
      end
    end
  end

  start_of_closed_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_history_start_valid |-> !open_q[ingress_history_start_tag]);

  end_of_open_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_history_end_valid
    |-> open_q[ingress_history_end_tag]
        || (ingress_history_start_valid
            && ingress_history_start_tag == ingress_history_end_tag));

endmodule

bind dmsn_history dmsn_history_checker u_history_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .ingress_history_tail_valid (ingress_history_tail_valid),
    .ingress_history_tail_line  (ingress_history_tail_line),
    .ingress_history_write_valid(ingress_history_write_valid),
    .ingress_history_write_line (ingress_history_write.line),
    .ingress_history_write_beat (ingress_history_write.beat),
    .ingress_history_start_valid(ingress_history_start_valid),
    .ingress_history_start_tag  (ingress_history_start_tag),
    .ingress_history_end_valid  (ingress_history_end_valid),
    .ingress_history_end_tag    (ingress_history_end_tag),
    .held_valid                 (held_valid_q),
    .held_parity                (held_write_q.line[0]),
    .held_beat                  (held_write_q.beat)
);
