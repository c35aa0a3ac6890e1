// ============================================================================
// dmsn_tracker_harness.sv : tracker under its neighbours' contracts
// ============================================================================

module dmsn_tracker_harness
  import dmsn_pkg::*;
#(
    parameter int PROGRESS_BOUND  = 20,
    parameter int RESULT_LATENCY  = 4,
    parameter int FREE_LATENCY    = 2,
    parameter int CHAIN_LIMIT     = 2,
    parameter int CHAIN_LIMIT_MAX = 3,
    parameter int PENDING_LIMIT   = 6
) (
    input logic                  clk,
    input logic            [7:0] chain_limit,
    input logic                  candidate_valid,
    input candidate_t            candidate,
    input logic                  command_valid,
    input bucket_request_t       command_request,
    input logic                  cache_ready,
    input compare_result_t [1:0] result,
    input logic                  drain_valid,
    input entry_t                drain_entry,
    input logic            [2:0] drain_pair,
    input logic                  free_valid,
    input entry_t                free_entry
);

  localparam int PENDING_BITS = $clog2(PENDING_LIMIT + 3);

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

  logic                  collector_tracker_valid;
  candidate_t            collector_tracker_candidate;
  logic                  tracker_collector_ready;
  logic                  command_tracker_valid;
  bucket_request_t       command_tracker_request;
  logic                  cache_tracker_ready;
  compare_result_t [1:0] compare_tracker_result;
  logic                  release_tracker_drain_valid;
  entry_t                release_tracker_drain_entry;
  logic                  release_tracker_free_valid;
  entry_t                release_tracker_free_entry;
  logic            [7:0] regs_tracker_chain_limit;
  logic            [1:0] tracker_cache_valid;
  lookup_t         [1:0] tracker_cache_lookup;
  logic                  tracker_release_valid;
  reorder_write_t        tracker_release_write;
  logic                  tracker_init_done;
  logic                  tracker_command_ready;
  logic                  tracker_command_read_valid;
  bucket_row_t           tracker_command_read_data;
  sig_t            [1:0] tracker_release_drain_sig;
  counter_steps_t        tracker_counts;
  causes_t               tracker_causes;

  dmsn_tracker u_tracker (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .tracker_init_done          (tracker_init_done),
      .regs_tracker_chain_limit   (regs_tracker_chain_limit),
      .collector_tracker_valid    (collector_tracker_valid),
      .collector_tracker_candidate(collector_tracker_candidate),
      .tracker_collector_ready    (tracker_collector_ready),
      .command_tracker_valid      (command_tracker_valid),
      .command_tracker_request    (command_tracker_request),
      .tracker_command_ready      (tracker_command_ready),
      .tracker_command_read_valid (tracker_command_read_valid),
      .tracker_command_read_data  (tracker_command_read_data),
      .tracker_cache_valid        (tracker_cache_valid),
      .tracker_cache_lookup       (tracker_cache_lookup),
      .cache_tracker_ready        (cache_tracker_ready),
      .compare_tracker_result     (compare_tracker_result),
      .tracker_release_valid      (tracker_release_valid),
      .tracker_release_write      (tracker_release_write),
      .release_tracker_drain_valid(release_tracker_drain_valid),
      .release_tracker_drain_entry(release_tracker_drain_entry),
      .release_tracker_drain_pair (drain_pair),
      .tracker_release_drain_sig  (tracker_release_drain_sig),
      .release_tracker_free_valid (release_tracker_free_valid),
      .release_tracker_free_entry (release_tracker_free_entry),
      .tracker_counts             (tracker_counts),
      .tracker_causes             (tracker_causes)
  );

  dmsn_tracker_formal #(
      .PROGRESS_BOUND(PROGRESS_BOUND),
      .PENDING_BITS  (PENDING_BITS)
  ) u_formal (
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
      .row_allocate               (u_tracker.row_allocate),
      .allocate_entry             (u_tracker.allocate_entry),
      .allocate_slot              (u_tracker.context_s2.slot),
      .row_update                 (u_tracker.row_update),
      .row_entry                  (u_tracker.row_entry)
  );

  // ==========================================================================
  // Collector: slots in order, reused only once written
  // ==========================================================================

  slot_index_t                       next_slot_q;
  logic        [REORDER_ENTRIES-1:0] busy_q;
  logic                              accept;

  assign accept = collector_tracker_valid && tracker_collector_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_slot_q <= '0;
      busy_q      <= '0;
    end else begin
      if (accept) begin
        next_slot_q <= next_slot_q + 1'b1;
      end
      if (tracker_release_valid) begin
        busy_q[tracker_release_write.slot] <= 1'b0;
      end
      if (accept) begin
        busy_q[collector_tracker_candidate.slot] <= 1'b1;
      end
    end
  end

  // Fingerprints, bucket, class and end position are left at zero because
  // the bucket rows read back are unconstrained, which covers every outcome
  // of the fingerprint compare.
  always_comb begin
    collector_tracker_candidate      = '0;
    collector_tracker_candidate.mark = candidate.mark;
    collector_tracker_candidate.last = candidate.last;
    collector_tracker_candidate.tag  = candidate.tag;
    collector_tracker_candidate.slot = candidate.slot;
    collector_tracker_valid          = candidate_valid;
  end

  always @(posedge clk) begin
    if (rst_n && collector_tracker_valid) begin
      assume (candidate.slot == next_slot_q);
      assume (!busy_q[candidate.slot]);
      assume (!candidate.mark || candidate.last);
    end
  end

  // ==========================================================================
  // Entries owed to release and lookups owed by the cache
  // ==========================================================================

  typedef logic [PENDING_BITS-1:0] pending_t;

  logic     [TRACKER_ENTRIES-1:0] owed_q;
  pending_t [TRACKER_ENTRIES-1:0] pending;
  logic                           write_owes;

  assign pending = u_formal.pending_q;
  assign write_owes = tracker_release_valid && !tracker_release_write.mark
                   && (tracker_release_write.match_count > match_count_t'(2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      if (release_tracker_free_valid) begin
        owed_q[release_tracker_free_entry] <= 1'b0;
      end
      if (write_owes) begin
        owed_q[tracker_release_write.entry] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Invariants of the harness
  // ==========================================================================

  // These terms tie the ghost tables to the tracker's own state, so that the
  // slot and entry properties close by induction. Every accepted slot sits
  // in exactly one place: stage 1, stage 2, the immediate queue, an entry or
  // the reorder write register. Every entry's state agrees with the ghost
  // owner, and its outstanding count is the lookups still queued plus those
  // owed by the cache.
  localparam logic [1:0] ENTRY_FREE = 2'd0;
  localparam logic [1:0] ENTRY_ACTIVE = 2'd1;
  localparam logic [1:0] ENTRY_DONE = 2'd2;
  localparam logic [1:0] ENTRY_DRAIN = 2'd3;
  localparam int COUNT_BITS = 6;

  // Copies of the tracker's queue layouts
  typedef struct packed {
    entry_t     entry;
    row_t       row;
    logic [7:0] depth;
  } walk_copy_t;

  typedef struct packed {
    entry_t              entry;
    tag_t                tag;
    pos_t                end_pos;
    class_t              class_index;
    logic [SLOTS-1:0]    mask;
    record_t [SLOTS-1:0] record;
  } issue_copy_t;

  typedef logic [COUNT_BITS-1:0] count_t;

  function automatic count_t ones(input logic [SLOTS-1:0] mask);
    count_t total;
    total = '0;
    for (int s = 0; s < SLOTS; s++) begin
      total = total + count_t'(mask[s]);
    end
    return total;
  endfunction

  logic                                      row_valid_s1;
  logic                                      home_s1;
  logic                                      row_valid_s2;
  logic                                      home_s2;
  logic                                      home_row_s1;
  logic                                      home_row_s2;
  logic                                      walk_row_s1;
  logic                                      walk_row_s2;
  candidate_t                                candidate_s1;
  candidate_t                                context_s2;
  candidate_t                                walk_context_s1;
  entry_t                                    entry_s1;
  entry_t                                    entry_s2;
  logic           [TRACKER_ENTRIES-1:0][1:0] state;
  logic                                      write_valid;
  entry_t                                    write_entry;
  logic                                      release_valid;
  reorder_write_t                            release_write;
  logic                                      release_owned;
  entry_t                                    release_entry;
  logic           [                3:0]      immediate_fill;
  logic           [                2:0]      immediate_read;
  logic           [                3:0]      walk_fill;
  logic           [                2:0]      walk_read;
  logic           [                2:0]      issue_fill;
  logic           [                1:0]      issue_read;
  logic           [          SLOTS-1:0]      issued;
  logic           [                1:0]      lookup_valid;

  assign row_valid_s1    = u_tracker.row_valid_s1;
  assign home_s1         = u_tracker.home_s1;
  assign row_valid_s2    = u_tracker.row_valid_s2;
  assign home_s2         = u_tracker.home_s2;
  assign home_row_s1     = row_valid_s1 && home_s1;
  assign home_row_s2     = row_valid_s2 && home_s2;
  assign walk_row_s1     = row_valid_s1 && !home_s1;
  assign walk_row_s2     = row_valid_s2 && !home_s2;
  assign candidate_s1    = u_tracker.candidate_s1;
  assign context_s2      = u_tracker.context_s2;
  assign walk_context_s1 = u_tracker.walk_info_s1;
  assign entry_s1        = u_tracker.entry_s1;
  assign entry_s2        = u_tracker.entry_s2;
  assign state           = u_tracker.u_entries.state_q;
  assign write_valid     = u_tracker.u_entries.write_valid_q;
  assign write_entry     = u_tracker.u_entries.write_entry_q;
  assign release_valid   = u_tracker.u_entries.release_valid_q;
  assign release_write   = u_tracker.u_entries.release_write_q;
  assign release_owned   = release_valid && u_formal.slot_owner_q[release_write.slot];
  assign release_entry   = u_formal.slot_entry_q[release_write.slot];
  assign immediate_fill  = u_tracker.u_entries.u_immediate_fifo.count_q;
  assign immediate_read  = u_tracker.u_entries.u_immediate_fifo.read_pointer_q;
  assign walk_fill       = u_tracker.u_walk_fifo.count_q;
  assign walk_read       = u_tracker.u_walk_fifo.read_pointer_q;
  assign issue_fill      = u_tracker.u_issue_fifo.count_q;
  assign issue_read      = u_tracker.u_issue_fifo.read_pointer_q;
  assign issued          = u_tracker.issued_q;
  assign lookup_valid    = u_tracker.lookup_valid_q;

  // Queues never overflow and keep their pointers in step
  logic queues_ok;

  assign queues_ok = (4'(issue_fill) + 4'(row_valid_s1) + 4'(row_valid_s2) <= 4'd4)
      && (5'(immediate_fill) + 5'(row_valid_s1) + 5'(row_valid_s2) <= 5'd8)
      && (walk_fill <= 4'd8)
      && (u_tracker.u_entries.u_immediate_fifo.write_pointer_q == immediate_read + 3'(immediate_fill))
      && (u_tracker.u_walk_fifo.write_pointer_q == walk_read + 3'(walk_fill))
      && (u_tracker.u_issue_fifo.write_pointer_q == issue_read + 2'(issue_fill))
      && ((issue_fill != '0) || (issued == '0))
      && (lookup_valid != 2'b10)
      && (u_tracker.init_active_q ? (!row_valid_s1 && !row_valid_s2 && (issue_fill == '0)
                                     && (immediate_fill == '0) && (walk_fill == '0)
                                     && (lookup_valid == '0) && !write_valid && !release_valid
                                     && (state == '0) && (busy_q == '0))
                                  : 1'b1);

  // Slot places
  logic [REORDER_ENTRIES-1:0] slot_ok;
  logic [TRACKER_ENTRIES-1:0] entry_holds;

  for (genvar e = 0; e < TRACKER_ENTRIES; e++) begin : g_holds
    assign entry_holds[e] = (state[e] == ENTRY_ACTIVE) || (state[e] == ENTRY_DONE)
        || ((state[e] == ENTRY_DRAIN) && write_valid && (write_entry == entry_t'(e)));
  end

  for (genvar slot = 0; slot < REORDER_ENTRIES; slot++) begin : g_slot
    localparam slot_index_t SLOT = slot_index_t'(slot);
    count_t                    places;
    logic                      fields_ok;
    logic                      owner;
    logic   [TAG_BITS + 1 : 0] expected;

    assign owner = u_formal.slot_owner_q[slot];
    assign expected = {
      u_formal.slot_mark_q[slot], u_formal.slot_last_q[slot], u_formal.slot_tag_q[slot]
    };

    always_comb begin
      places = '0;
      fields_ok = 1'b1;
      if (home_row_s1 && (candidate_s1.slot == SLOT)) begin
        places = places + 1'b1;
        fields_ok = fields_ok && !owner && (u_tracker.mark_s1 == candidate_s1.mark)
                  && ({candidate_s1.mark, candidate_s1.last, candidate_s1.tag} == expected);
      end
      if (home_row_s2 && (context_s2.slot == SLOT)) begin
        places = places + 1'b1;
        fields_ok = fields_ok && !owner && (u_tracker.mark_s2 == context_s2.mark)
                  && ({context_s2.mark, context_s2.last, context_s2.tag} == expected);
      end
      for (int item = 0; item < 8; item++) begin
        reorder_write_t queued;
        queued = u_tracker.u_entries.u_immediate_fifo.storage_q[3'(immediate_read+3'(item))];
        if ((4'(item) < immediate_fill) && (queued.slot == SLOT)) begin
          places = places + 1'b1;
          fields_ok = fields_ok && !owner && (queued.match_count == '0)
                    && ({queued.mark, queued.last, queued.tag} == expected);
        end
      end
      for (int e = 0; e < TRACKER_ENTRIES; e++) begin
        if (entry_holds[e] && (u_formal.entry_slot_q[e] == SLOT)) begin
          places = places + 1'b1;
          fields_ok = fields_ok && owner && (u_formal.slot_entry_q[slot] == entry_t'(e))
                    && !u_formal.slot_mark_q[slot];
        end
      end
      if (release_valid && (release_write.slot == SLOT)) begin
        places = places + 1'b1;
        fields_ok = fields_ok
                  && ({release_write.mark, release_write.last, release_write.tag} == expected);
      end
    end

    assign slot_ok[slot] = fields_ok && (busy_q[slot] == u_formal.armed_q[slot])
        && (places == count_t'(u_formal.armed_q[slot]))
        && (!u_formal.slot_owner_q[slot]
            || (u_formal.armed_q[slot] && u_formal.owned_q[u_formal.slot_entry_q[slot]]
                && (u_formal.entry_slot_q[u_formal.slot_entry_q[slot]] == SLOT)));
  end

  // Entry states against the ghost owner
  logic   [TRACKER_ENTRIES-1:0] entry_ok;
  logic   [TRACKER_ENTRIES-1:0] lookups_ok;
  logic   [TRACKER_ENTRIES-1:0] matches_ok;
  count_t                       free_count;
  count_t                       reserved;

  always_comb begin
    free_count = '0;
    for (int e = 0; e < TRACKER_ENTRIES; e++) begin
      free_count = free_count + count_t'(state[e] == ENTRY_FREE);
    end
  end

  assign reserved = count_t'(home_row_s1 && !u_tracker.mark_s1)
                  + count_t'(home_row_s2 && !u_tracker.mark_s2);

  for (genvar e = 0; e < TRACKER_ENTRIES; e++) begin : g_entry
    localparam entry_t ENTRY = entry_t'(e);
    candidate_t   stored    [2];
    count_t       walks;
    count_t       queued;
    logic         fields_ok;
    logic         released;
    logic         writing;
    slot_index_t  slot;
    match_count_t kept;
    logic         live;
    logic         kept_ok;

    assign stored[0] = u_tracker.u_entries.u_context.g_copy[0].u_copy.g_flops.memory[e];
    assign stored[1] = u_tracker.u_entries.u_context.g_copy[1].u_copy.g_flops.memory[e];
    assign slot = u_formal.entry_slot_q[e];
    assign released = release_owned && (release_entry == ENTRY);
    assign writing = write_valid && (write_entry == ENTRY);
    assign live = u_formal.owned_q[e] && u_formal.armed_q[slot] && u_formal.slot_owner_q[slot]
                && (u_formal.slot_entry_q[slot] == ENTRY);
    assign kept = u_tracker.u_entries.lane_count_q[0][e] + u_tracker.u_entries.lane_count_q[1][e];

    always_comb begin
      walks = '0;
      queued = '0;
      fields_ok = 1'b1;
      for (int item = 0; item < 8; item++) begin
        walk_copy_t walk;
        walk = u_tracker.u_walk_fifo.storage_q[3'(walk_read+3'(item))];
        if ((4'(item) < walk_fill) && (walk.entry == ENTRY)) begin
          walks = walks + 1'b1;
        end
      end
      if (walk_row_s1 && (entry_s1 == ENTRY)) begin
        walks = walks + 1'b1;
        fields_ok = fields_ok && (walk_context_s1.tag == u_formal.slot_tag_q[slot]);
      end
      if (walk_row_s2 && (entry_s2 == ENTRY)) begin
        walks = walks + 1'b1;
        fields_ok = fields_ok && (context_s2.tag == u_formal.slot_tag_q[slot]);
      end
      for (int item = 0; item < 4; item++) begin
        issue_copy_t issue;
        issue = u_tracker.u_issue_fifo.storage_q[2'(issue_read+2'(item))];
        if ((3'(item) < issue_fill) && (issue.entry == ENTRY)) begin
          queued = queued + ones(issue.mask & ((item == 0) ? ~issued : '1));
          fields_ok = fields_ok && (issue.tag == u_formal.slot_tag_q[slot]);
        end
      end
      for (int item = 0; item < 4; item++) begin
        issue_copy_t issue;
        issue = u_tracker.u_issue_fifo.storage_q[2'(issue_read+2'(item))];
        if (3'(item) < issue_fill) begin
          fields_ok = fields_ok && (issue.mask != '0)
                    && ((item != 0) || ((issue.mask & ~issued) != '0));
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (lookup_valid[lane] && (u_tracker.lookup_q[lane].entry == ENTRY)) begin
          queued = queued + 1'b1;
          fields_ok = fields_ok && (u_tracker.lookup_q[lane].tag == u_formal.slot_tag_q[slot]);
        end
      end
    end

    // Matches kept by the lanes, with the overflow flag standing for 17
    assign kept_ok = (kept <= match_count_t'(REPORT_CAP))
        && (!u_tracker.u_entries.overflow_q[e] || (kept == match_count_t'(REPORT_CAP)))
        && (u_formal.matches_q[e] == (u_tracker.u_entries.overflow_q[e]
                                      ? match_count_t'(REPORT_CAP + 1) : kept));

    // State against the ghost owner
    always_comb begin
      entry_ok[e] = 1'b1;
      case (state[e])
        ENTRY_FREE: begin
          entry_ok[e] = (walks == '0) && (u_formal.owned_q[e] == released) && !owed_q[e]
              && (!released || (release_write.match_count <= match_count_t'(2)));
        end
        ENTRY_ACTIVE: begin
          entry_ok[e] = live && !owed_q[e] && !released
              && (walks == count_t'(u_tracker.u_entries.walk_q[e]));
        end
        ENTRY_DONE: begin
          entry_ok[e] = live && !owed_q[e] && !released && (walks == '0);
        end
        default: begin
          entry_ok[e] = u_formal.owned_q[e] && (walks == '0)
              && (owed_q[e] == !(writing || released)) && !(writing && released)
              && (!writing || live)
              && (!released || ((release_write.match_count > match_count_t'(2))
                                && !release_write.mark));
        end
      endcase

      // The stored candidate of a held entry
      if (live) begin
        for (int copy = 0; copy < 2; copy++) begin
          entry_ok[e] = entry_ok[e] && (stored[copy].slot == slot)
              && (stored[copy].tag == u_formal.slot_tag_q[slot])
              && (stored[copy].last == u_formal.slot_last_q[slot])
              && !stored[copy].mark;
        end
      end
      if (writing) begin
        entry_ok[e] = entry_ok[e] && (u_tracker.u_entries.context_read[1] == stored[1]);
      end
      if (walk_row_s1 && (entry_s1 == ENTRY)) begin
        entry_ok[e] = entry_ok[e] && (walk_context_s1 == stored[0]);
      end
      if (released) begin
        entry_ok[e] = entry_ok[e] && (release_write.entry == ENTRY);
      end
      if (released && (state[e] == ENTRY_FREE)) begin
        entry_ok[e] = entry_ok[e] && (!(home_row_s2 && !u_tracker.mark_s2)
                                      || (u_tracker.u_entries.allocate_entry_q != ENTRY));
      end
    end

    // Lookups still queued and answers owed
    always_comb begin
      lookups_ok[e] = fields_ok;
      if (state[e] == ENTRY_ACTIVE) begin
        lookups_ok[e] = lookups_ok[e]
            && (u_tracker.u_entries.outstanding_q[e] == 11'(pending[e]) + 11'(queued));
      end else begin
        lookups_ok[e] = lookups_ok[e] && (queued == '0) && (pending[e] == '0);
      end
    end

    // Matches counted for the reorder write
    always_comb begin
      matches_ok[e] = 1'b1;
      if ((state[e] == ENTRY_ACTIVE) || (state[e] == ENTRY_DONE)) begin
        matches_ok[e] = kept_ok;
      end
      if (writing) begin
        matches_ok[e] = kept_ok && (u_tracker.u_entries.write_count_q == u_formal.matches_q[e]);
      end
      if (released) begin
        matches_ok[e] = matches_ok[e] && (release_write.match_count == u_formal.matches_q[e]);
      end
    end
  end

  // Reservations and the entry chosen for the next allocation
  logic reserve_ok;

  assign reserve_ok = (free_count >= reserved)
      && (count_t'(u_tracker.u_entries.available_q) == free_count - reserved)
      && (!(home_row_s2 && !u_tracker.mark_s2)
          || (state[u_tracker.u_entries.allocate_entry_q] == ENTRY_FREE))
      && (!write_valid || (state[write_entry] == ENTRY_DRAIN))
      && (!release_valid || u_formal.slot_owner_q[release_write.slot]
          || (release_write.match_count == '0));

  always_comb begin
    if (rst_n) begin
      tracker_invariant_queues : assert (queues_ok);
      tracker_invariant_slots : assert (&slot_ok);
      tracker_invariant_entries : assert (&entry_ok);
      tracker_invariant_lookups : assert (&lookups_ok);
      tracker_invariant_matches : assert (&matches_ok);
      tracker_invariant_reserve : assert (reserve_ok);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cover_entry_write : cover (tracker_release_valid && write_owes);
      cover_walk : cover (u_tracker.walk_grant);
      cover_pair_issue : cover (tracker_cache_valid == 2'b11 && cache_tracker_ready);
      cover_entry_reused : cover (u_tracker.row_allocate && (u_tracker.allocate_entry != '0));
      cover_free : cover (release_tracker_free_valid);
    end
  end

`ifdef DMSN_FORMAL_PROGRESS

  // ==========================================================================
  // Progress environment: fixed latencies, no command or drain traffic
  // ==========================================================================

  logic   [RESULT_LATENCY-1:0][1:0] result_valid_q;
  entry_t [RESULT_LATENCY-1:0]      result_entry_q;
  logic   [  FREE_LATENCY-1:0]      free_valid_q;
  entry_t [  FREE_LATENCY-1:0]      free_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= '0;
      free_valid_q   <= '0;
    end else begin
      result_valid_q <= {result_valid_q[RESULT_LATENCY-2:0], tracker_cache_valid};
      free_valid_q   <= {free_valid_q[FREE_LATENCY-2:0], write_owes};
    end
  end

  always_ff @(posedge clk) begin
    result_entry_q <= {result_entry_q[RESULT_LATENCY-2:0], tracker_cache_lookup[0].entry};
    free_entry_q   <= {free_entry_q[FREE_LATENCY-2:0], tracker_release_write.entry};
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      compare_tracker_result[lane]       = result[lane];
      compare_tracker_result[lane].valid = result_valid_q[RESULT_LATENCY-1][lane];
      compare_tracker_result[lane].entry = result_entry_q[RESULT_LATENCY-1];
      compare_tracker_result[lane].error = 1'b0;
    end
  end

  assign cache_tracker_ready         = 1'b1;
  assign command_tracker_valid       = 1'b0;
  assign command_tracker_request     = '0;
  assign release_tracker_drain_valid = 1'b0;
  assign release_tracker_drain_entry = '0;
  assign release_tracker_free_valid  = free_valid_q[FREE_LATENCY-1];
  assign release_tracker_free_entry  = free_entry_q[FREE_LATENCY-1];
  assign regs_tracker_chain_limit    = 8'(CHAIN_LIMIT);

`else

  // ==========================================================================
  // Safety environment: any order and timing the contracts allow
  // ==========================================================================

  always_comb begin
    compare_tracker_result = result;
    for (int lane = 0; lane < 2; lane++) begin
      compare_tracker_result[lane].sig = '0;
    end
    command_tracker_request       = '0;
    command_tracker_request.write = command_request.write;
    command_tracker_request.row   = command_request.row;
  end

  assign cache_tracker_ready         = cache_ready;
  assign command_tracker_valid       = command_valid;
  assign release_tracker_drain_valid = drain_valid;
  assign release_tracker_drain_entry = drain_entry;
  assign release_tracker_free_valid  = free_valid;
  assign release_tracker_free_entry  = free_entry;
  assign regs_tracker_chain_limit    = chain_limit;

  // An answer follows its lookup, and two answers in a cycle share an entry
  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (result[lane].valid) begin
          assume (pending[result[lane].entry] != '0);
          assume (!(result[lane].match && result[lane].error));
        end
      end
      if (result[0].valid && result[1].valid) begin
        assume (result[0].entry == result[1].entry);
        assume (pending[result[0].entry] > pending_t'(1));
      end
      // Lookups wait in the cache while one entry has many outstanding
      for (int lane = 0; lane < 2; lane++) begin
        if (cache_ready && tracker_cache_valid[lane]) begin
          assume (pending[tracker_cache_lookup[lane].entry] < pending_t'(PENDING_LIMIT));
        end
      end
      assume (chain_limit <= 8'(CHAIN_LIMIT_MAX));
      if (drain_valid) begin
        assume (owed_q[drain_entry]);
      end
      if (free_valid) begin
        assume (owed_q[free_entry]);
      end
    end
  end
`endif

endmodule
