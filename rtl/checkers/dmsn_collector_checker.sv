// ============================================================================
// dmsn_collector_checker.sv : candidate collector assertions
// ============================================================================

module dmsn_collector_checker
  import dmsn_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              bloom_collector_valid,
    input logic        [BEAT_COUNT_BITS-1:0] bloom_collector_count,
    input logic                              bloom_collector_last,
    input probe_mask_t                       bloom_collector_hit,
    input logic        [                1:0] collector_ingress_credit,
    input logic                              release_collector_free,
    input logic                              collector_tracker_valid,
    input candidate_t                        collector_tracker_candidate,
    input logic                              tracker_collector_ready,
    input logic                              beat_keep,
    input logic                              beat_done,
    input logic                              emit,
    input logic                              hit_found,
    input logic                              head_last,
    input logic        [     REORDER_BITS:0] slot_credit
);

  localparam int DEPTH = COLLECTOR_DEPTH;
  localparam int OCCUPANCY_BITS = $clog2(DEPTH + 1) + 1;
  localparam int PENDING_BITS = 16;
  localparam int HIT_BITS = BEAT_BYTES * CLASSES;
  localparam int CLASS_SHIFT = $clog2(HIT_BITS + 1);
  localparam logic [CLASS_SHIFT-1:0] CLASS_SCALE = CLASS_SHIFT'(CLASSES);
  localparam logic [HIT_BITS-1:0] FIRST_HIT = 1;
  localparam logic [REORDER_BITS:0] SLOTS_HELD = (REORDER_BITS + 1)'(REORDER_ENTRIES);
  localparam logic [OCCUPANCY_BITS-1:0] FULL = OCCUPANCY_BITS'(DEPTH);

  logic sent;

  assign sent = collector_tracker_valid && tracker_collector_ready;

  // ==========================================================================
  // Handshake and credits
  // ==========================================================================

  dmsn_handshake_checker #(
      .WIDTH($bits(candidate_t))
  ) u_candidate_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (collector_tracker_valid),
      .ready  (tracker_collector_ready),
      .payload(collector_tracker_candidate)
  );

  credit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) collector_ingress_credit != 2'd3);

  slot_credit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) slot_credit <= SLOTS_HELD);

  slot_free_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_collector_free |-> slot_credit < SLOTS_HELD || emit);

  // ==========================================================================
  // Hit FIFO occupancy
  // ==========================================================================

  // Ingress spends one credit per beat, so a kept beat always finds a free
  // entry. A beat arriving at a full FIFO means the credit loop broke.
  logic [OCCUPANCY_BITS-1:0] occupancy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else if (beat_keep != beat_done) begin
      occupancy_q <= beat_keep ? occupancy_q + 1'b1 : occupancy_q - 1'b1;
    end
  end

  fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_keep |-> occupancy_q < FULL || beat_done);

  fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) beat_done |-> occupancy_q != '0);

  // ==========================================================================
  // Input beats
  // ==========================================================================

  hit_within_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    bloom_collector_valid |-> (HIT_BITS'(bloom_collector_hit)
      & ~((FIRST_HIT << (CLASS_SCALE * bloom_collector_count)) - FIRST_HIT)) == '0);

  mark_from_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) emit && !hit_found |-> head_last);

  // ==========================================================================
  // Output order
  // ==========================================================================

  logic                           previous_valid_q;
  logic                           previous_last_q;
  tag_t                           previous_tag_q;
  pos_t                           previous_end_pos_q;
  class_t                         previous_class_q;
  slot_index_t                    previous_slot_q;
  logic        [PENDING_BITS-1:0] ends_pending_q;
  logic                           last_in;
  logic                           last_out;

  assign last_in  = bloom_collector_valid && bloom_collector_last;
  assign last_out = sent && collector_tracker_candidate.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_valid_q <= 1'b0;
      ends_pending_q   <= '0;
    end else begin
      if (sent) begin
        previous_valid_q <= 1'b1;
      end
      if (last_in != last_out) begin
        ends_pending_q <= last_in ? ends_pending_q + 1'b1 : ends_pending_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sent) begin
      previous_last_q <= collector_tracker_candidate.last;
      previous_tag_q <= collector_tracker_candidate.tag;
      previous_end_pos_q <= collector_tracker_candidate.end_pos;
      previous_class_q <= collector_tracker_candidate.class_index;
      previous_slot_q <= collector_tracker_candidate.slot;
    end
  end

  slots_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    sent && previous_valid_q |-> collector_tracker_candidate.slot == previous_slot_q + 1'b1);

  packet_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    sent && previous_valid_q && !previous_last_q
    |-> collector_tracker_candidate.tag == previous_tag_q);

  position_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    sent && previous_valid_q && !previous_last_q && !collector_tracker_candidate.mark
    |-> {collector_tracker_candidate.end_pos, collector_tracker_candidate.class_index}
        > {previous_end_pos_q, previous_class_q});

  one_last_per_packet :
  assert property (@(posedge clk) disable iff (!rst_n) last_out |-> ends_pending_q != '0);

  mark_ends_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    sent && collector_tracker_candidate.mark |-> collector_tracker_candidate.last);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  reorder_full :
  cover property (@(posedge clk) disable iff (!rst_n) slot_credit == '0);

  tracker_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n)
    collector_tracker_valid && !tracker_collector_ready);

  end_mark :
  cover property (@(posedge clk) disable iff (!rst_n) emit && !hit_found);

endmodule

bind dmsn_collector dmsn_collector_checker u_collector_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .bloom_collector_valid      (bloom_collector_valid),
    .bloom_collector_count      (bloom_collector_beat.meta.count),
    .bloom_collector_last       (bloom_collector_beat.meta.last),
    .bloom_collector_hit        (bloom_collector_hit),
    .collector_ingress_credit   (collector_ingress_credit),
    .release_collector_free     (release_collector_free),
    .collector_tracker_valid    (collector_tracker_valid),
    .collector_tracker_candidate(collector_tracker_candidate),
    .tracker_collector_ready    (tracker_collector_ready),
    .beat_keep                  (beat_keep),
    .beat_done                  (beat_done),
    .emit                       (emit),
    .hit_found                  (hit_found),
    .head_last                  (head_entry.last),
    .slot_credit                (slot_credit_q)
);
