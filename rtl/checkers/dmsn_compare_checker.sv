// ============================================================================
// dmsn_compare_checker.sv : comparator lane and latency assertions
// ============================================================================

module dmsn_compare_checker
  import dmsn_pkg::*;
#(
    parameter int LATENCY = 5
) (
    input logic                  clk,
    input logic                  rst_n,
    input record_lane_t    [1:0] cache_compare_lane,
    input logic                  compare_history_valid,
    input compare_result_t [1:0] compare_tracker_result
);

  // ==========================================================================
  // Lane pairing
  // ==========================================================================

  lanes_share_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    cache_compare_lane[0].valid && cache_compare_lane[1].valid
    |-> (cache_compare_lane[0].lookup.tag == cache_compare_lane[1].lookup.tag)
        && (cache_compare_lane[0].lookup.end_pos == cache_compare_lane[1].lookup.end_pos));

  window_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    compare_history_valid == (cache_compare_lane[0].valid || cache_compare_lane[1].valid));

  // ==========================================================================
  // Fixed latency
  // ==========================================================================

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    result_follows_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
      cache_compare_lane[lane].valid
      |-> ##LATENCY compare_tracker_result[lane].valid
          && (compare_tracker_result[lane].entry == $past(
        cache_compare_lane[lane].lookup.entry, LATENCY
    )));

    result_has_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
      compare_tracker_result[lane].valid |-> $past(
        cache_compare_lane[lane].valid, LATENCY
    ));

    error_never_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
      compare_tracker_result[lane].valid && compare_tracker_result[lane].error
      |-> !compare_tracker_result[lane].match);

    lane_error_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      cache_compare_lane[lane].valid && cache_compare_lane[lane].error
      |-> ##LATENCY compare_tracker_result[lane].error);
  end

endmodule

bind dmsn_compare dmsn_compare_checker u_compare_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cache_compare_lane    (cache_compare_lane),
    .compare_history_valid (compare_history_valid),
    .compare_tracker_result(compare_tracker_result)
);
