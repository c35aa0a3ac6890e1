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

  // ==========================================================================
  // Cover points
  // ==========================================================================

  localparam int START_BITS = POS_BITS + 2;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);

  typedef logic signed [START_BITS-1:0] start_t;

  for (genvar lane = 0; lane < 2; lane++) begin : g_cover
    record_lane_t lane_in;
    start_t       start;
    start_t       end_position;
    start_t       length;
    logic         start_earlier_beat;

    assign lane_in = cache_compare_lane[lane];
    assign end_position = start_t'({2'b00, lane_in.lookup.end_pos});
    assign length = start_t'({8'h00, lane_in.data[18]});
    assign start = end_position - length + start_t'(1);
    assign start_earlier_beat = (start >>> BEAT_SHIFT) != (end_position >>> BEAT_SHIFT);

    match_in_carried_bytes :
    cover property (@(posedge clk) disable iff (!rst_n)
      lane_in.valid && !lane_in.error && (start < 0)
      ##LATENCY compare_tracker_result[lane].match);

    match_from_earlier_beat :
    cover property (@(posedge clk) disable iff (!rst_n)
      lane_in.valid && !lane_in.error && (start >= 0) && start_earlier_beat
      ##LATENCY compare_tracker_result[lane].match);

    nocase_match :
    cover property (@(posedge clk) disable iff (!rst_n)
      lane_in.valid && !lane_in.error && lane_in.data[20][0]
      ##LATENCY compare_tracker_result[lane].match);

    malformed_record :
    cover property (@(posedge clk) disable iff (!rst_n)
      lane_in.valid && !lane_in.error ##LATENCY compare_tracker_result[lane].error);

    read_error_record :
    cover property (@(posedge clk) disable iff (!rst_n) lane_in.valid && lane_in.error);
  end

endmodule

bind dmsn_compare dmsn_compare_checker u_compare_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cache_compare_lane    (cache_compare_lane),
    .compare_history_valid (compare_history_valid),
    .compare_tracker_result(compare_tracker_result)
);
