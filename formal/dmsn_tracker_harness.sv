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
