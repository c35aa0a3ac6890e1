// ============================================================================
// dmsn_police_harness.sv : candidate collector under free beats and policing
// ============================================================================

module dmsn_police_harness
  import dmsn_pkg::*;
(
    input logic        clk,
    input logic        beat_valid,
    input scan_beat_t  beat,
    input probe_mask_t hit,
    input logic        fail,
    input logic        free,
    input logic        ready
);

  localparam int HIT_BITS = BEAT_BYTES * CLASSES;
  localparam int DEPTH = COLLECTOR_DEPTH;
  localparam int HELD_BITS = $clog2(DEPTH + 1);
  localparam int WHOLE_BITS = POLICE_BURST_BITS;
  localparam int SPENT_BITS = $clog2(HIT_BITS + 1);

  typedef logic [HELD_BITS-1:0] held_t;
  typedef logic [WHOLE_BITS-1:0] whole_t;
  typedef logic [SPENT_BITS-1:0] spent_t;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic           [1:0] collector_ingress_credit;
  logic                 collector_ingress_lower;
  tag_t                 collector_ingress_lower_tag;
  logic                 collector_tracker_valid;
  candidate_t           collector_tracker_candidate;
  logic                 collector_release_policed_valid;
  tag_t                 collector_release_policed_tag;
  logic                 collector_release_policed_flag;
  counter_steps_t       collector_counts;

  dmsn_collector u_collector (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .bloom_collector_valid          (beat_valid),
      .bloom_collector_beat           (beat),
      .bloom_collector_hit            (hit),
      .bloom_collector_fail           (fail),
      .collector_ingress_credit       (collector_ingress_credit),
      .collector_ingress_lower        (collector_ingress_lower),
      .collector_ingress_lower_tag    (collector_ingress_lower_tag),
      .release_collector_free         (free),
      .collector_tracker_valid        (collector_tracker_valid),
      .collector_tracker_candidate    (collector_tracker_candidate),
      .tracker_collector_ready        (ready),
      .collector_release_policed_valid(collector_release_policed_valid),
      .collector_release_policed_tag  (collector_release_policed_tag),
      .collector_release_policed_flag (collector_release_policed_flag),
      .collector_counts               (collector_counts)
  );

  // ==========================================================================
  // Contracts
  // ==========================================================================

  // Ingress sends a beat only against a credit, and release frees only
  // slots that the collector holds. Beats, hits, fail flags and policing
  // fields are otherwise free, also within one packet.
  held_t held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + held_t'(beat_valid) - held_t'(collector_ingress_credit);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (!beat_valid || held_q < held_t'(DEPTH));
      assume (!free || u_collector.slot_credit_q < (REORDER_BITS + 1)'(REORDER_ENTRIES));
    end
  end

  // ==========================================================================
  // Ghost: candidates of the head beat and hits dropped in the packet
  // ==========================================================================

  logic                         head_valid;
  logic                         head_load;
  logic                         head_last;
  logic                         head_spend;
  logic                         emit_candidate;
  logic                         beat_done;
  logic                         skip_dropped;
  police_level_t                level;
  logic          [HIT_BITS-1:0] left_after;
  logic                         dropped_now;
  logic                         head_first_q;
  whole_t                       budget_q;
  whole_t                       budget;
  spent_t                       spent_q;
  logic                         packet_dropped_q;
  logic                         flag_expected_q;

  assign head_valid     = u_collector.head_valid_q;
  assign head_load      = u_collector.head_load;
  assign head_last      = u_collector.head_entry.last;
  assign head_spend     = u_collector.u_police.head_spend_q;
  assign emit_candidate = u_collector.emit_candidate;
  assign beat_done      = u_collector.beat_done;
  assign skip_dropped   = u_collector.skip && u_collector.skip_charged;
  assign level          = u_collector.u_police.level_q;

  assign budget         = head_first_q ? level[POLICE_LEVEL_BITS-1-:WHOLE_BITS] : budget_q;
  assign left_after     = u_collector.remaining & ~(emit_candidate ? u_collector.hit_pick : '0);
  assign dropped_now    = beat_done && head_spend && left_after != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_first_q     <= 1'b0;
      budget_q         <= '0;
      spent_q          <= '0;
      packet_dropped_q <= 1'b0;
      flag_expected_q  <= 1'b0;
    end else begin
      head_first_q <= head_load;
      if (head_first_q) begin
        budget_q <= budget;
      end
      if (head_load) begin
        spent_q <= '0;
      end else if (emit_candidate && head_spend) begin
        spent_q <= spent_q + 1'b1;
      end
      // A skipped charged beat drops every hit, and may open the next packet
      // in the cycle that ends this one
      if (skip_dropped) begin
        packet_dropped_q <= 1'b1;
      end else if (beat_done && head_last) begin
        packet_dropped_q <= 1'b0;
      end else if (dropped_now) begin
        packet_dropped_q <= 1'b1;
      end
      flag_expected_q <= packet_dropped_q || dropped_now;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      police_within_level :
      assert (!(head_valid && head_spend && emit_candidate) || WHOLE_BITS'(spent_q) < budget);
      police_flag_on_drop :
      assert (!collector_release_policed_valid
              || collector_release_policed_flag == flag_expected_q);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cover_flagged : cover (collector_release_policed_valid && collector_release_policed_flag);
      cover_spent_to_zero :
      cover (head_valid && head_spend && emit_candidate && budget == whole_t'(2)
             && spent_q == spent_t'(1));
      cover_forward :
      cover (head_load && head_valid && u_collector.u_police.follow
                             && u_collector.u_police.next_entry.start);
      cover_skip : cover (skip_dropped);
    end
  end

endmodule
