// ============================================================================
// dmsn_reassembly_reader_checker.sv : release reader queue room
// ============================================================================

module dmsn_reassembly_reader_checker (
    input logic clk,
    input logic rst_n,
    input logic queue_push,
    input logic queue_push_ready,
    input logic output_push,
    input logic output_push_ready
);

  segment_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_push_ready);

  output_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) output_push |-> output_push_ready);

endmodule

bind dmsn_reassembly_reader dmsn_reassembly_reader_checker u_reassembly_reader_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .queue_push       (fetch_wait_q),
    .queue_push_ready (queue_push_ready),
    .output_push      (landing_q),
    .output_push_ready(output_push_ready)
);
