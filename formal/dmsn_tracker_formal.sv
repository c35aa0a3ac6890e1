// ============================================================================
// dmsn_tracker_formal.sv : tracker slot, entry and progress properties
// ============================================================================

module dmsn_tracker_formal
  import dmsn_pkg::*;
#(
    parameter int PROGRESS_BOUND = 4096,
    parameter int PENDING_BITS   = $clog2(SLOTS * 256 + 1) + 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  collector_tracker_valid,
    input candidate_t            collector_tracker_candidate,
    input logic                  tracker_collector_ready,
    input logic            [1:0] tracker_cache_valid,
    input lookup_t         [1:0] tracker_cache_lookup,
    input logic                  cache_tracker_ready,
    input compare_result_t [1:0] compare_tracker_result,
    input logic                  tracker_release_valid,
    input reorder_write_t        tracker_release_write,
    input logic                  release_tracker_free_valid,
    input entry_t                release_tracker_free_entry,
    input logic                  row_allocate,
    input entry_t                allocate_entry,
    input slot_index_t           allocate_slot,
    input logic                  row_update,
    input entry_t                row_entry
);

  localparam match_count_t SATURATED = match_count_t'(REPORT_CAP + 1);

  typedef logic [PENDING_BITS-1:0] pending_t;

  // ==========================================================================
  // Ghost slots
  // ==========================================================================

  logic                              accept;
  slot_index_t                       write_slot;
  logic        [REORDER_ENTRIES-1:0] armed_q;
  tag_t        [REORDER_ENTRIES-1:0] slot_tag_q;
  logic        [REORDER_ENTRIES-1:0] slot_mark_q;
  logic        [REORDER_ENTRIES-1:0] slot_last_q;
  logic        [REORDER_ENTRIES-1:0] slot_owner_q;
  entry_t      [REORDER_ENTRIES-1:0] slot_entry_q;

  assign accept     = collector_tracker_valid && tracker_collector_ready;
  assign write_slot = tracker_release_write.slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q      <= '0;
      slot_owner_q <= '0;
    end else begin
      if (tracker_release_valid) begin
        armed_q[write_slot]      <= 1'b0;
        slot_owner_q[write_slot] <= 1'b0;
      end
      if (row_allocate) begin
        slot_owner_q[allocate_slot] <= 1'b1;
      end
      if (accept) begin
        armed_q[collector_tracker_candidate.slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      slot_tag_q[collector_tracker_candidate.slot]  <= collector_tracker_candidate.tag;
      slot_mark_q[collector_tracker_candidate.slot] <= collector_tracker_candidate.mark;
      slot_last_q[collector_tracker_candidate.slot] <= collector_tracker_candidate.last;
    end
    if (row_allocate) begin
      slot_entry_q[allocate_slot] <= allocate_entry;
    end
  end

  // ==========================================================================
  // Ghost entries
  // ==========================================================================

  logic         [TRACKER_ENTRIES-1:0] owned_q;
  slot_index_t  [TRACKER_ENTRIES-1:0] entry_slot_q;
  pending_t     [TRACKER_ENTRIES-1:0] pending_q;
  match_count_t [TRACKER_ENTRIES-1:0] matches_q;
  logic                               write_owned;
  entry_t                             write_entry;
  logic                               write_frees;
  logic         [                1:0] handed;
  logic         [                1:0] answered;
  logic         [                1:0] hit;

  assign write_owned = tracker_release_valid && slot_owner_q[write_slot];
  assign write_entry = slot_entry_q[write_slot];
  assign write_frees = write_owned && (tracker_release_write.match_count <= match_count_t'(2));

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assign handed[lane]   = tracker_cache_valid[lane] && cache_tracker_ready;
    assign answered[lane] = compare_tracker_result[lane].valid;
    assign hit[lane]      = answered[lane] && compare_tracker_result[lane].match;
  end

  for (genvar e = 0; e < TRACKER_ENTRIES; e++) begin : g_entry
    localparam entry_t ENTRY = entry_t'(e);
    pending_t     pending_next;
    match_count_t hits_here;
    logic         freed_here;

    always_comb begin
      pending_next = pending_q[e];
      hits_here    = '0;
      for (int lane = 0; lane < 2; lane++) begin
        if (handed[lane] && (tracker_cache_lookup[lane].entry == ENTRY)) begin
          pending_next = pending_next + 1'b1;
        end
        if (answered[lane] && (compare_tracker_result[lane].entry == ENTRY)) begin
          pending_next = pending_next - 1'b1;
        end
        if (hit[lane] && (compare_tracker_result[lane].entry == ENTRY)) begin
          hits_here = hits_here + 1'b1;
        end
      end
    end

    assign freed_here = (write_frees && (write_entry == ENTRY))
                      || (release_tracker_free_valid && (release_tracker_free_entry == ENTRY));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owned_q[e]   <= 1'b0;
        pending_q[e] <= '0;
        matches_q[e] <= '0;
      end else begin
        pending_q[e] <= pending_next;
        if (row_allocate && (allocate_entry == ENTRY)) begin
          owned_q[e]   <= 1'b1;
          matches_q[e] <= '0;
        end else begin
          if (freed_here) begin
            owned_q[e] <= 1'b0;
          end
          if ({1'b0, matches_q[e]} + {1'b0, hits_here} > {1'b0, SATURATED}) begin
            matches_q[e] <= SATURATED;
          end else begin
            matches_q[e] <= matches_q[e] + hits_here;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (row_allocate && (allocate_entry == ENTRY)) begin
        entry_slot_q[e] <= allocate_slot;
      end
    end
  end

  // ==========================================================================
  // Property terms
  // ==========================================================================

  logic [1:0] lookup_ok;
  logic       write_ok;
  logic       write_fields_ok;
  logic       entry_write_ok;
  logic       allocate_ok;
  logic       update_ok;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lookup
    entry_t lookup_entry;
    assign lookup_entry = tracker_cache_lookup[lane].entry;
    assign lookup_ok[lane] = !tracker_cache_valid[lane]
        || (owned_q[lookup_entry] && armed_q[entry_slot_q[lookup_entry]]
            && (tracker_cache_lookup[lane].tag == slot_tag_q[entry_slot_q[lookup_entry]]));
  end

  // Exactly one write per accepted slot, carrying its mark, last flag and tag
  assign write_ok = !tracker_release_valid || armed_q[write_slot];
  assign write_fields_ok = !tracker_release_valid
      || ((tracker_release_write.mark == slot_mark_q[write_slot])
          && (tracker_release_write.last == slot_last_q[write_slot])
          && (tracker_release_write.tag == slot_tag_q[write_slot]));

  // An entry result is written after its last answer, with every match counted
  assign entry_write_ok = !tracker_release_valid
      || (write_owned ? ((tracker_release_write.entry == write_entry)
                         && (pending_q[write_entry] == '0)
                         && (tracker_release_write.match_count == matches_q[write_entry]))
                      : (tracker_release_write.match_count == '0));

  // Entries are held by one slot at a time
  assign allocate_ok = !row_allocate
      || (!owned_q[allocate_entry] && armed_q[allocate_slot] && !slot_owner_q[allocate_slot]);
  assign update_ok = !(row_update && !row_allocate) || owned_q[row_entry];

  // ==========================================================================
  // Progress
  // ==========================================================================

`ifdef FORMAL
  localparam int AGE_BITS = $clog2(PROGRESS_BOUND + 1);

  (* anyconst *) slot_index_t watched_slot;
  logic [AGE_BITS-1:0] age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (armed_q[watched_slot]) begin
      age_q <= (age_q == AGE_BITS'(PROGRESS_BOUND)) ? age_q : age_q + 1'b1;
    end else begin
      age_q <= '0;
    end
  end

  // ==========================================================================
  // Assertions, formal
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      tracker_write_once : assert (write_ok);
      tracker_write_fields : assert (write_fields_ok);
      tracker_entry_write : assert (entry_write_ok);
      tracker_allocate_free : assert (allocate_ok);
      tracker_update_owned : assert (update_ok);
      tracker_lookup_owned : assert (lookup_ok == 2'b11);
`ifdef DMSN_FORMAL_PROGRESS
      tracker_progress : assert (age_q < AGE_BITS'(PROGRESS_BOUND));
      cover_progress_write :
      cover ((age_q != '0) && tracker_release_valid && (write_slot == watched_slot));
`endif
    end
  end
`else

  // ==========================================================================
  // Assertions, simulation
  // ==========================================================================

  tracker_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) write_ok);

  tracker_write_fields :
  assert property (@(posedge clk) disable iff (!rst_n) write_fields_ok);

  tracker_entry_write :
  assert property (@(posedge clk) disable iff (!rst_n) entry_write_ok);

  tracker_allocate_free :
  assert property (@(posedge clk) disable iff (!rst_n) allocate_ok);

  tracker_update_owned :
  assert property (@(posedge clk) disable iff (!rst_n) update_ok);

  tracker_lookup_owned :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_ok == 2'b11);

  for (genvar slot = 0; slot < REORDER_ENTRIES; slot++) begin : g_progress
    tracker_progress :
    assert property (@(posedge clk) disable iff (!rst_n)
      accept && (collector_tracker_candidate.slot == slot_index_t'(slot))
      |=> ##[0:PROGRESS_BOUND-1] (tracker_release_valid && (write_slot == slot_index_t'(slot))));
  end
`endif

endmodule

`ifndef FORMAL
bind dmsn_tracker dmsn_tracker_formal u_tracker_formal (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .collector_tracker_valid    (collector_tracker_valid),
    .collector_tracker_candidate(collector_tracker_candidate),
    .tracker_collector_ready    (tracker_collector_ready),
    .tracker_cache_valid        (tracker_cache_valid),
    .tracker_cache_lookup       (tracker_cache_lookup),
    .cache_tracker_ready        (cache_tracker_ready),
    .compare_tracker_result     (compare_tracker_result),
    .tracker_release_valid      (tracker_release_valid),
    .tracker_release_write      (tracker_release_write),
    .release_tracker_free_valid (release_tracker_free_valid),
    .release_tracker_free_entry (release_tracker_free_entry),
    .row_allocate               (row_allocate),
    .allocate_entry             (allocate_entry),
    .allocate_slot              (context_s2.slot),
    .row_update                 (row_update),
    .row_entry                  (row_entry)
);
`endif
