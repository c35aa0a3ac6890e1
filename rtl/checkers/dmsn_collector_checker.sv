// ============================================================================
// dmsn_collector_checker.sv : candidate collector assertions
// ============================================================================

module dmsn_collector_checker
  import dmsn_pkg::*;
#(
    parameter int HIT_BITS = BEAT_BYTES * CLASSES
) (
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
    input logic        [     REORDER_BITS:0] slot_credit,
    input logic                              head_load,
    input logic        [       HIT_BITS-1:0] remaining,
    input logic        [       HIT_BITS-1:0] hit_pick,
    input logic                              emit_candidate,
    input logic                              head_spend,
    input logic                              blocked,
    input logic                              skip,
    input logic                              skip_charged,
    input logic                              drop_any,
    input logic                              collector_release_policed_valid,
    input logic                              collector_release_policed_flag
);

  localparam int DEPTH = COLLECTOR_DEPTH;
  localparam int OCCUPANCY_BITS = $clog2(DEPTH + 1) + 1;
  localparam int PENDING_BITS = 16;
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
    end else begin
      occupancy_q <= occupancy_q + OCCUPANCY_BITS'(beat_keep) - OCCUPANCY_BITS'(beat_done)
                   - OCCUPANCY_BITS'(skip);
    end
  end

  fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_keep |-> occupancy_q < FULL || beat_done || skip);

  fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_done || skip |-> occupancy_q >= OCCUPANCY_BITS'(beat_done) + OCCUPANCY_BITS'(skip));

  // ==========================================================================
  // Input beats
  // ==========================================================================

  hit_within_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    bloom_collector_valid |-> (HIT_BITS'(bloom_collector_hit)
      & ~((FIRST_HIT << (CLASS_SCALE * bloom_collector_count)) - FIRST_HIT)) == '0);

  mark_from_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) emit && !emit_candidate |-> head_last);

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
  // Policing
  // ==========================================================================

  // The level, budget and burst of the head beat are checked by the police
  // checker. A dropped hit is one left in the beat when the beat finishes.
  logic                    head_first_q;
  logic [    HIT_BITS-1:0] left_after;
  logic                    dropped_now;
  logic                    packet_dropped_q;
  logic                    flag_expected_q;
  logic [PENDING_BITS-1:0] pulses_ahead_q;

  assign left_after  = remaining & ~(emit_candidate ? hit_pick : '0);
  assign dropped_now = beat_done && head_spend && left_after != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_first_q     <= 1'b0;
      packet_dropped_q <= 1'b0;
      flag_expected_q  <= 1'b0;
      pulses_ahead_q   <= '0;
    end else begin
      head_first_q <= head_load;
      // A skipped charged beat drops every hit, and may open the next packet
      // in the cycle that ends this one
      if (skip && skip_charged) begin
        packet_dropped_q <= 1'b1;
      end else if (beat_done && head_last) begin
        packet_dropped_q <= 1'b0;
      end else if (dropped_now) begin
        packet_dropped_q <= 1'b1;
      end
      flag_expected_q <= packet_dropped_q || dropped_now;
      if (collector_release_policed_valid != last_out) begin
        pulses_ahead_q <= last_out ? pulses_ahead_q - 1'b1 : pulses_ahead_q + 1'b1;
      end
    end
  end

  police_flag_on_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    collector_release_policed_valid |-> collector_release_policed_flag == flag_expected_q);

  police_pulse_before_mark :
  assert property (@(posedge clk) disable iff (!rst_n) last_out |-> pulses_ahead_q != '0);

  police_pulse_per_packet :
  assert property (@(posedge clk) disable iff (!rst_n) pulses_ahead_q <= ends_pending_q);

  police_pulse_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_done && head_last |=> collector_release_policed_valid);

  police_pulse_only_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(beat_done && head_last) |=> !collector_release_policed_valid);

  // A head beat that spends nothing is blocked only in the dropped mode, as
  // the police checker holds, so such a beat that is not blocked is open
  police_open_keeps_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_done && !head_spend && !blocked |-> left_after == '0);

  police_skip_alone :
  assert property (@(posedge clk) disable iff (!rst_n) skip |-> !drop_any && head_load);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  police_exceed_by_one :
  cover property (@(posedge clk) disable iff (!rst_n) dropped_now && $onehot(left_after));

  police_drop_whole_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
    head_first_q && head_spend && beat_done && !emit_candidate && remaining != '0);

  police_skip_beat :
  cover property (@(posedge clk) disable iff (!rst_n) skip && skip_charged);

  police_skip_at_packet_end :
  cover property (@(posedge clk) disable iff (!rst_n) skip && beat_done && head_last);

  reorder_full :
  cover property (@(posedge clk) disable iff (!rst_n) slot_credit == '0);

  tracker_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n)
    collector_tracker_valid && !tracker_collector_ready);

  end_mark :
  cover property (@(posedge clk) disable iff (!rst_n) emit && !hit_found);

endmodule

bind dmsn_collector dmsn_collector_checker u_collector_checker (
    .clk                            (clk),
    .rst_n                          (rst_n),
    .bloom_collector_valid          (bloom_collector_valid),
    .bloom_collector_count          (bloom_collector_beat.meta.count),
    .bloom_collector_last           (bloom_collector_beat.meta.last),
    .bloom_collector_hit            (bloom_collector_hit),
    .collector_ingress_credit       (collector_ingress_credit),
    .release_collector_free         (release_collector_free),
    .collector_tracker_valid        (collector_tracker_valid),
    .collector_tracker_candidate    (collector_tracker_candidate),
    .tracker_collector_ready        (tracker_collector_ready),
    .beat_keep                      (beat_keep),
    .beat_done                      (beat_done),
    .emit                           (emit),
    .hit_found                      (hit_found),
    .head_last                      (head_entry.last),
    .slot_credit                    (slot_credit_q),
    .head_load                      (head_load),
    .remaining                      (remaining),
    .hit_pick                       (hit_pick),
    .emit_candidate                 (emit_candidate),
    .head_spend                     (head_spend),
    .blocked                        (blocked),
    .skip                           (skip),
    .skip_charged                   (skip_charged),
    .drop_any                       (drop_any),
    .collector_release_policed_valid(collector_release_policed_valid),
    .collector_release_policed_flag (collector_release_policed_flag)
);
