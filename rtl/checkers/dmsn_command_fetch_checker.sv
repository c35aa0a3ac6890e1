// ============================================================================
// dmsn_command_fetch_checker.sv : descriptor prefetch buffer and ring reads
// ============================================================================

module dmsn_command_fetch_checker
  import dmsn_command_pkg::*;
#(
    parameter int COUNT_BITS       = $clog2(PREFETCH_DEPTH + 1),
    parameter int OUTSTANDING_BITS = $clog2(2 * PREFETCH_DEPTH + 1)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        axi_command_valid,
    input logic                        fetch_engine_valid,
    input logic                        buffer_push,
    input logic [      COUNT_BITS-1:0] buffer_count_q,
    input logic [      COUNT_BITS-1:0] reserved_q,
    input logic [OUTSTANDING_BITS-1:0] outstanding_q
);

  localparam logic [COUNT_BITS-1:0] DEPTH_COUNT = COUNT_BITS'(PREFETCH_DEPTH);

  // Prefetch buffer and ring read accounting
  buffer_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_push |-> buffer_count_q < DEPTH_COUNT);

  reservation_covers_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_count_q <= reserved_q);

  beat_was_requested :
  assert property (@(posedge clk) disable iff (!rst_n) axi_command_valid |-> outstanding_q != '0);

  // The command cover takes the engine's valid as a filled buffer
  valid_from_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_engine_valid == (buffer_count_q != '0));

endmodule

bind dmsn_command_fetch dmsn_command_fetch_checker u_command_fetch_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .axi_command_valid (axi_command_valid),
    .fetch_engine_valid(fetch_engine_valid),
    .buffer_push       (buffer_push),
    .buffer_count_q    (buffer_count_q),
    .reserved_q        (reserved_q),
    .outstanding_q     (outstanding_q)
);
