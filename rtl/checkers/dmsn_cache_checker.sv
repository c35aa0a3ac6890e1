// ============================================================================
// dmsn_cache_checker.sv : record cache assertions
// ============================================================================

module dmsn_cache_checker
  import dmsn_pkg::*;
#(
    parameter int WAITS = 2 * FILLS
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               cache_init_done,
    input logic         [                1:0] tracker_cache_valid,
    input lookup_t      [                1:0] tracker_cache_lookup,
    input logic                               cache_tracker_ready,
    input record_lane_t [                1:0] cache_compare_lane,
    input logic                               command_cache_invalidate_valid,
    input record_t                            command_cache_invalidate_record,
    input logic                               cache_command_invalidate_ready,
    input logic                               cache_axi_valid,
    input logic         [      FILL_BITS-1:0] cache_axi_id,
    input record_t                            cache_axi_record,
    input logic                               axi_cache_ready,
    input logic                               axi_cache_valid,
    input logic         [      FILL_BITS-1:0] axi_cache_id,
    input logic         [          FILLS-1:0] fill_valid_q,
    input logic         [          FILLS-1:0] fill_issued_q,
    input logic         [          FILLS-1:0] fill_returned_q,
    input logic         [          FILLS-1:0] fill_stale_q,
    input logic         [          FILLS-1:0] fill_error_q,
    input logic         [          WAITS-1:0] wait_valid_q,
    input logic         [                1:0] s1_valid_q,
    input logic         [                1:0] s2_valid_q,
    input logic                               install,
    input logic         [      FILL_BITS-1:0] s1_fill_q,
    input logic         [                1:0] lane_alloc,
    input logic         [                1:0] lane_miss,
    input logic         [      FILL_BITS-1:0] lane_fill_0,
    input logic         [      FILL_BITS-1:0] lane_fill_1,
    input logic         [  $clog2(WAITS)-1:0] lane_wait_0,
    input logic         [  $clog2(WAITS)-1:0] lane_wait_1,
    input logic         [     CACHE_WAYS-1:0] way_hit_0,
    input logic         [     CACHE_WAYS-1:0] way_hit_1,
    input logic         [$clog2(FILLS+1)-1:0] fill_free_q,
    input logic         [$clog2(WAITS+1)-1:0] wait_free_q,
    input logic                               lookup_s1,
    input logic                               replay_s1
);

  localparam int FLIGHT_BITS = $clog2(WAITS + 8);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  logic [1:0] lane_hold;
  lookup_t [1:0] lookup_hold;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_hold[lane]   = tracker_cache_valid[lane];
      lookup_hold[lane] = tracker_cache_valid[lane] ? tracker_cache_lookup[lane] : '0;
    end
  end

  dmsn_handshake_checker #(
      .WIDTH(2 + 2 * $bits(lookup_t))
  ) u_lookup_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (|tracker_cache_valid),
      .ready  (cache_tracker_ready),
      .payload({lane_hold, lookup_hold})
  );

  dmsn_handshake_checker #(
      .WIDTH(RECORD_BITS)
  ) u_invalidate_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (command_cache_invalidate_valid),
      .ready  (cache_command_invalidate_ready),
      .payload(command_cache_invalidate_record)
  );

  dmsn_handshake_checker #(
      .WIDTH(FILL_BITS + RECORD_BITS)
  ) u_fill_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cache_axi_valid),
      .ready  (axi_cache_ready),
      .payload({cache_axi_id, cache_axi_record})
  );

  ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cache_init_done |-> !cache_tracker_ready && !cache_command_invalidate_ready);

  // ==========================================================================
  // Output lanes
  // ==========================================================================

  lanes_one_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
    cache_compare_lane[0].valid && cache_compare_lane[1].valid
    |-> cache_compare_lane[0].lookup.tag == cache_compare_lane[1].lookup.tag
        && cache_compare_lane[0].lookup.end_pos == cache_compare_lane[1].lookup.end_pos);

  lane_one_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      cache_compare_lane[0].valid
  ) && !$isunknown(
      cache_compare_lane[1].valid
  ));

  // ==========================================================================
  // Fill table
  // ==========================================================================

  return_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_cache_valid |-> fill_valid_q[axi_cache_id] && fill_issued_q[axi_cache_id]
                        && !fill_returned_q[axi_cache_id]);

  request_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    cache_axi_valid |-> fill_valid_q[cache_axi_id] && fill_issued_q[cache_axi_id]
                        && !fill_returned_q[cache_axi_id]);

  install_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
    install |-> fill_valid_q[s1_fill_q] && !fill_stale_q[s1_fill_q] && !fill_error_q[s1_fill_q]);

  alloc_free_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lane_alloc[0] |-> !fill_valid_q[lane_fill_0]) and (lane_alloc[1] |-> !fill_valid_q[lane_fill_1]));

  alloc_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) &lane_alloc |-> lane_fill_0 != lane_fill_1);

  wait_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lane_miss[0] |-> !wait_valid_q[lane_wait_0]) and (lane_miss[1] |-> !wait_valid_q[lane_wait_1]));

  wait_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) &lane_miss |-> lane_wait_0 != lane_wait_1);

  fill_free_counted :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fill_free_q) == FILLS - $countones(
      fill_valid_q
  ));

  wait_free_counted :
  assert property (@(posedge clk) disable iff (!rst_n) int'(wait_free_q) == WAITS - $countones(
      wait_valid_q
  ));

  one_way_per_record :
  assert property (@(posedge clk) disable iff (!rst_n) cache_init_done |-> $onehot0(
      way_hit_0
  ) && $onehot0(
      way_hit_1
  ));

  // ==========================================================================
  // Lookup conservation
  // ==========================================================================

  // Every accepted lane is waiting, in the pipeline or on the output, until
  // it leaves on cache_compare_lane exactly once.
  logic [FLIGHT_BITS-1:0] flight_q;
  logic [FLIGHT_BITS-1:0] flight_held;
  logic [            1:0] accepted;
  logic [            1:0] leaving;

  assign accepted = (|tracker_cache_valid && cache_tracker_ready)
                  ? 2'(tracker_cache_valid[0]) + 2'(tracker_cache_valid[1]) : 2'd0;
  assign leaving = 2'(cache_compare_lane[0].valid) + 2'(cache_compare_lane[1].valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + FLIGHT_BITS'(accepted) - FLIGHT_BITS'(leaving);
    end
  end

  always_comb begin
    flight_held = FLIGHT_BITS'(unsigned'($countones(wait_valid_q))) +
        FLIGHT_BITS'(unsigned'($countones(s2_valid_q))) + FLIGHT_BITS'(leaving);
    if (lookup_s1) begin
      flight_held = flight_held + FLIGHT_BITS'(unsigned'($countones(s1_valid_q)));
    end
    if (replay_s1) begin
      flight_held = flight_held + 1'b1;
    end
  end

  lookups_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) flight_q == flight_held);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // A fill turns stale only when an invalidation names its record
  logic [FILLS-1:0] stale_before_q;
  logic [FILLS-1:0] turned_stale;

  always_ff @(posedge clk) begin
    stale_before_q <= fill_stale_q;
  end

  assign turned_stale = fill_valid_q & fill_stale_q & ~stale_before_q;

  miss_merged :
  cover property (@(posedge clk) disable iff (!rst_n) lane_miss[0] && !lane_alloc[0]);

  invalidate_waited_line :
  cover property (@(posedge clk) disable iff (!rst_n) (turned_stale & ~fill_returned_q) != '0);

  invalidate_returned_fill :
  cover property (@(posedge clk) disable iff (!rst_n) (turned_stale & fill_returned_q) != '0);

  fill_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) fill_free_q == '0);

  fill_error :
  cover property (@(posedge clk) disable iff (!rst_n) (fill_valid_q & fill_error_q) != '0);

endmodule

bind dmsn_cache dmsn_cache_checker #(
    .WAITS(WAITS)
) u_cache_checker (
    .clk                            (clk),
    .rst_n                          (rst_n),
    .cache_init_done                (cache_init_done),
    .tracker_cache_valid            (tracker_cache_valid),
    .tracker_cache_lookup           (tracker_cache_lookup),
    .cache_tracker_ready            (cache_tracker_ready),
    .cache_compare_lane             (cache_compare_lane),
    .command_cache_invalidate_valid (command_cache_invalidate_valid),
    .command_cache_invalidate_record(command_cache_invalidate_record),
    .cache_command_invalidate_ready (cache_command_invalidate_ready),
    .cache_axi_valid                (cache_axi_valid),
    .cache_axi_id                   (cache_axi_id),
    .cache_axi_record               (cache_axi_record),
    .axi_cache_ready                (axi_cache_ready),
    .axi_cache_valid                (axi_cache_valid),
    .axi_cache_id                   (axi_cache_id),
    .fill_valid_q                   (fill_valid_q),
    .fill_issued_q                  (fill_issued_q),
    .fill_returned_q                (fill_returned_q),
    .fill_stale_q                   (fill_stale_q),
    .fill_error_q                   (fill_error_q),
    .wait_valid_q                   (wait_valid_q),
    .s1_valid_q                     (s1_valid_q),
    .s2_valid_q                     (s2_valid_q),
    .install                        (install),
    .s1_fill_q                      (s1_fill_q),
    .lane_alloc                     (lane_alloc),
    .lane_miss                      (lane_miss),
    .lane_fill_0                    (lane_fill[0]),
    .lane_fill_1                    (lane_fill[1]),
    .lane_wait_0                    (lane_wait[0]),
    .lane_wait_1                    (lane_wait[1]),
    .way_hit_0                      (way_hit[0]),
    .way_hit_1                      (way_hit[1]),
    .fill_free_q                    (fill_free_q),
    .wait_free_q                    (wait_free_q),
    .lookup_s1                      (s1_op_q == OP_LOOKUP),
    .replay_s1                      (replay_s1)
);
