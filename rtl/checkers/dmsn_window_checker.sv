// ============================================================================
// dmsn_window_checker.sv : window builder assertions
// ============================================================================

module dmsn_window_checker
  import dmsn_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          ingress_window_valid,
    input ingress_beat_t ingress_window_beat,
    input logic          window_hash_valid,
    input scan_beat_t    window_hash_beat,
    input probe_mask_t   window_hash_window_valid
);

  typedef logic [BEAT_COUNT_BITS-1:0] count_t;

  fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) window_hash_valid == $past(
      ingress_window_valid
  ));

  meta_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_hash_valid |-> (window_hash_beat.meta == $past(
      ingress_window_beat.meta
  )));

  beat_bytes_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_hash_valid
    |-> (beat_data_t'(window_hash_beat.raw[WINDOW_BYTES-1:HISTORY_BYTES])
         == $past(
      ingress_window_beat.data
  )));

  for (genvar position = 0; position < BEAT_BYTES; position++) begin : g_position
    windows_inside_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      window_hash_valid && (window_hash_beat.meta.count <= count_t'(position))
      |-> (window_hash_window_valid[position] == '0));
  end

endmodule

bind dmsn_window dmsn_window_checker u_window_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ingress_window_valid    (ingress_window_valid),
    .ingress_window_beat     (ingress_window_beat),
    .window_hash_valid       (window_hash_valid),
    .window_hash_beat        (window_hash_beat),
    .window_hash_window_valid(window_hash_window_valid)
);
