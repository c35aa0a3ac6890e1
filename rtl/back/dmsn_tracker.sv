// ============================================================================
// dmsn_tracker.sv : bucket table walk and record lookup issue
// ============================================================================

module dmsn_tracker
  import dmsn_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  tracker_init_done,
    input  logic            [7:0] regs_tracker_chain_limit,
    input  logic                  collector_tracker_valid,
    input  candidate_t            collector_tracker_candidate,
    output logic                  tracker_collector_ready,
    input  logic                  command_tracker_valid,
    input  bucket_request_t       command_tracker_request,
    output logic                  tracker_command_ready,
    output logic                  tracker_command_read_valid,
    output bucket_row_t           tracker_command_read_data,
    output logic            [1:0] tracker_cache_valid,
    output lookup_t         [1:0] tracker_cache_lookup,
    input  logic                  cache_tracker_ready,
    input  compare_result_t [1:0] compare_tracker_result,
    output logic                  tracker_release_valid,
    output reorder_write_t        tracker_release_write,
    input  logic                  release_tracker_drain_valid,
    input  entry_t                release_tracker_drain_entry,
    input  logic            [2:0] release_tracker_drain_pair,
    output sig_t            [1:0] tracker_release_drain_sig,
    input  logic                  release_tracker_free_valid,
    input  entry_t                release_tracker_free_entry,
    output counter_steps_t        tracker_counts,
    output causes_t               tracker_causes
);

  // ==========================================================================
  // Sizes and local types
  // ==========================================================================

  localparam int ROW_WIDTH = $bits(bucket_row_t);
  localparam int ISSUE_DEPTH = 4;
  localparam int IMMEDIATE_DEPTH = 8;
  localparam int ISSUE_COUNT_BITS = $clog2(ISSUE_DEPTH + 1);
  localparam int IMMEDIATE_COUNT_BITS = $clog2(IMMEDIATE_DEPTH + 1);
  localparam int WALK_COUNT_BITS = $clog2(TRACKER_ENTRIES + 1);
  localparam logic [ISSUE_COUNT_BITS:0] ISSUE_LIMIT = (ISSUE_COUNT_BITS + 1)'(ISSUE_DEPTH);
  localparam logic [IMMEDIATE_COUNT_BITS:0] IMMEDIATE_LIMIT =
      (IMMEDIATE_COUNT_BITS + 1)'(IMMEDIATE_DEPTH);
  localparam int RECORD_COUNT_BITS = $clog2(SLOTS + 1);
  localparam int DEPTH_BITS = 8;

  typedef logic [SLOTS-1:0] slot_mask_t;
  typedef logic [DEPTH_BITS-1:0] depth_t;

  // Extension row still to be read for an entry
  typedef struct packed {
    entry_t entry;
    row_t   row;
    depth_t depth;
  } walk_t;

  // Agreeing records of one row waiting for lookup issue
  typedef struct packed {
    entry_t              entry;
    tag_t                tag;
    pos_t                end_pos;
    class_t              class_index;
    slot_mask_t          mask;
    record_t [SLOTS-1:0] record;
  } issue_t;

  function automatic logic [SLOT_BITS-1:0] first_set(input slot_mask_t mask);
    logic [SLOT_BITS-1:0] index;
    index = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (mask[s]) begin
        index = SLOT_BITS'(unsigned'(s));
      end
    end
    return index;
  endfunction

  function automatic logic [RECORD_COUNT_BITS-1:0] count_set(input slot_mask_t mask);
    logic [RECORD_COUNT_BITS-1:0] total;
    total = '0;
    for (int s = 0; s < SLOTS; s++) begin
      total = total + RECORD_COUNT_BITS'(mask[s]);
    end
    return total;
  endfunction

  // ==========================================================================
  // Initialization sweep
  // ==========================================================================

  logic init_active_q;
  row_t init_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_row_q    <= '0;
    end else if (init_active_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == row_t'(ROWS - 1)) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign tracker_init_done = !init_active_q;

  // ==========================================================================
  // Read port arbitration
  // ==========================================================================

  logic                                   command_grant;
  logic                                   command_read;
  logic                                   credits_ok;
  logic                                   walk_grant;
  logic                                   candidate_accept;
  logic                                   candidate_read;
  logic                                   entries_available;
  logic                                   walk_nonempty;
  walk_t                                  walk_head;
  logic        [    ISSUE_COUNT_BITS-1:0] issue_count;
  logic        [IMMEDIATE_COUNT_BITS-1:0] immediate_count;
  logic        [                     1:0] pipe_count;
  logic                                   table_read_enable;
  row_t                                   table_read_row;
  bucket_row_t                            table_read_data;
  logic                                   table_write_enable;
  row_t                                   table_write_row;
  bucket_row_t                            table_write_data;
  logic                                   row_valid_s1;
  logic                                   row_valid_s2;

  // Command requests take the port ahead of walks and candidates
  assign tracker_command_ready = !init_active_q;
  assign command_grant = !init_active_q && command_tracker_valid;
  assign command_read = command_grant && !command_tracker_request.write;

  // Room downstream for every row already in flight
  assign pipe_count = 2'(row_valid_s1) + 2'(row_valid_s2);
  assign credits_ok = ({1'b0, issue_count} + (ISSUE_COUNT_BITS + 1)'(pipe_count) < ISSUE_LIMIT)
                   && ({1'b0, immediate_count} + (IMMEDIATE_COUNT_BITS + 1)'(pipe_count)
                       < IMMEDIATE_LIMIT);

  assign walk_grant = !init_active_q && !command_tracker_valid && walk_nonempty && credits_ok;
  assign tracker_collector_ready = !init_active_q && !command_tracker_valid && !walk_nonempty
                                 && credits_ok && entries_available;
  assign candidate_accept = collector_tracker_valid && tracker_collector_ready;
  assign candidate_read = candidate_accept && !collector_tracker_candidate.mark;

  assign table_read_enable = command_read || walk_grant || candidate_read;
  always_comb begin
    if (command_read) begin
      table_read_row = command_tracker_request.row;
    end else if (walk_grant) begin
      table_read_row = walk_head.row;
    end else begin
      table_read_row = row_t'(collector_tracker_candidate.bucket);
    end
  end

  // Sweep writes first, then whole rows from the command engine
  assign table_write_enable = init_active_q || (command_grant && command_tracker_request.write);
  assign table_write_row    = init_active_q ? init_row_q : command_tracker_request.row;
  assign table_write_data   = init_active_q ? '0 : command_tracker_request.data;

  dmsn_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(ROW_WIDTH)
  ) u_bucket_table (
      .clk          (clk),
      .write_enable (table_write_enable),
      .write_address(table_write_row),
      .write_data   (table_write_data),
      .read_enable  (table_read_enable),
      .read_address (table_read_row),
      .read_data    (table_read_data)
  );

  // ==========================================================================
  // Stage 1: row read and fingerprint compare
  // ==========================================================================

  logic       mark_s1;
  logic       home_s1;
  candidate_t candidate_s1;
  entry_t     entry_s1;
  depth_t     depth_s1;
  logic       command_read_q;
  candidate_t walk_info_s1;
  candidate_t context_s1;
  slot_mask_t agree_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_s1   <= 1'b0;
      command_read_q <= 1'b0;
    end else begin
      row_valid_s1   <= candidate_accept || walk_grant;
      command_read_q <= command_read;
    end
  end

  always_ff @(posedge clk) begin
    if (candidate_accept || walk_grant) begin
      mark_s1      <= !walk_grant && collector_tracker_candidate.mark;
      home_s1      <= !walk_grant;
      candidate_s1 <= collector_tracker_candidate;
      entry_s1     <= walk_head.entry;
      depth_s1     <= walk_grant ? walk_head.depth : '0;
    end
  end

  assign tracker_command_read_valid = command_read_q;
  assign tracker_command_read_data = table_read_data;

  assign context_s1 = home_s1 ? candidate_s1 : walk_info_s1;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      agree_s1[s] = !mark_s1 && table_read_data.slot[s].valid
                  && (table_read_data.slot[s].fp == (table_read_data.slot[s].nocase
                                                     ? context_s1.fp_folded
                                                     : context_s1.fp_exact));
    end
  end

  // ==========================================================================
  // Stage 2: resolve, allocate, queue lookups and the next row
  // ==========================================================================

  logic                                   mark_s2;
  logic                                   home_s2;
  candidate_t                             context_s2;
  entry_t                                 entry_s2;
  depth_t                                 depth_s2;
  slot_mask_t                             agree_s2;
  record_t        [            SLOTS-1:0] record_s2;
  logic                                   next_valid_s2;
  row_t                                   next_s2;
  logic           [RECORD_COUNT_BITS-1:0] records_s2;
  logic                                   walk_continue_s2;
  logic                                   chain_error_s2;
  logic                                   needs_entry_s2;
  logic                                   immediate_push;
  reorder_write_t                         immediate_write;
  logic                                   row_update;
  logic                                   row_allocate;
  entry_t                                 allocate_entry;
  entry_t                                 row_entry;
  logic                                   issue_push;
  issue_t                                 issue_item;
  logic                                   walk_push;
  walk_t                                  walk_item;
  logic                                   walk_room;
  logic           [  WALK_COUNT_BITS-1:0] walk_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_s2 <= 1'b0;
    end else begin
      row_valid_s2 <= row_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid_s1) begin
      mark_s2       <= mark_s1;
      home_s2       <= home_s1;
      context_s2    <= context_s1;
      entry_s2      <= entry_s1;
      depth_s2      <= depth_s1;
      agree_s2      <= agree_s1;
      next_valid_s2 <= !mark_s1 && table_read_data.next_valid;
      next_s2       <= table_read_data.next;
      for (int s = 0; s < SLOTS; s++) begin
        record_s2[s] <= table_read_data.slot[s].record;
      end
    end
  end

  assign records_s2       = count_set(agree_s2);
  assign walk_continue_s2 = next_valid_s2 && (depth_s2 < regs_tracker_chain_limit);
  assign chain_error_s2   = next_valid_s2 && !(depth_s2 < regs_tracker_chain_limit);
  assign needs_entry_s2   = (agree_s2 != '0) || walk_continue_s2;

  // Marks and candidates that need no lookup
  assign immediate_push   = row_valid_s2 && home_s2 && (mark_s2 || !needs_entry_s2);
  always_comb begin
    immediate_write            = '0;
    immediate_write.slot       = context_s2.slot;
    immediate_write.mark       = mark_s2;
    immediate_write.last       = context_s2.last;
    immediate_write.tag        = context_s2.tag;
    immediate_write.end_pos    = context_s2.end_pos;
    immediate_write.scan_error = !mark_s2 && chain_error_s2;
  end

  // Entry bookkeeping
  assign row_allocate = row_valid_s2 && home_s2 && !mark_s2 && needs_entry_s2;
  assign row_update   = row_allocate || (row_valid_s2 && !home_s2);
  assign row_entry    = home_s2 ? allocate_entry : entry_s2;

  // Lookups of this row
  assign issue_push = row_update && (agree_s2 != '0);
  always_comb begin
    issue_item.entry       = row_entry;
    issue_item.tag         = context_s2.tag;
    issue_item.end_pos     = context_s2.end_pos;
    issue_item.class_index = context_s2.class_index;
    issue_item.mask        = agree_s2;
    issue_item.record      = record_s2;
  end

  // Next extension row
  assign walk_push       = row_update && walk_continue_s2;
  assign walk_item.entry = row_entry;
  assign walk_item.row   = next_s2;
  assign walk_item.depth = depth_s2 + 1'b1;

  dmsn_fifo #(
      .WIDTH($bits(walk_t)),
      .DEPTH(TRACKER_ENTRIES)
  ) u_walk_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(walk_push),
      .push_ready(walk_room),
      .push_data (walk_item),
      .pop_valid (walk_nonempty),
      .pop_ready (walk_grant),
      .pop_data  (walk_head),
      .count     (walk_count)
  );

  // ==========================================================================
  // Lookup issue, two lanes per cycle from one row
  // ==========================================================================

  logic                       issue_room;
  logic                       issue_nonempty;
  issue_t                     issue_queued;
  logic                       issue_enqueue;
  logic                       issue_pop;
  logic                       head_valid;
  issue_t                     issue_head;
  slot_mask_t                 issued_q;
  slot_mask_t                 remaining;
  logic       [SLOT_BITS-1:0] first_slot;
  logic       [SLOT_BITS-1:0] second_slot;
  slot_mask_t                 after_first;
  slot_mask_t                 after_second;
  logic                       lookup_load;
  logic                       head_taken;
  logic                       head_finished;
  logic       [          1:0] lookup_valid_q;
  lookup_t    [          1:0] lookup_q;

  // A row goes straight to the lookup register when the queue is empty, and
  // is queued only when it has lookups left for later cycles.
  assign head_valid    = issue_nonempty || issue_push;
  assign issue_head    = issue_nonempty ? issue_queued : issue_item;
  assign remaining     = issue_head.mask & ~issued_q;
  assign first_slot    = first_set(remaining);
  assign after_first   = remaining & ~(slot_mask_t'(1) << first_slot);
  assign second_slot   = first_set(after_first);
  assign after_second  = after_first & ~(slot_mask_t'(1) << second_slot);

  assign lookup_load   = (lookup_valid_q == '0) || cache_tracker_ready;
  assign head_taken    = lookup_load && head_valid;
  assign head_finished = head_taken && (after_second == '0);
  assign issue_pop     = head_finished && issue_nonempty;
  assign issue_enqueue = issue_push && !(head_finished && !issue_nonempty);

  dmsn_fifo #(
      .WIDTH($bits(issue_t)),
      .DEPTH(ISSUE_DEPTH)
  ) u_issue_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue_enqueue),
      .push_ready(issue_room),
      .push_data (issue_item),
      .pop_valid (issue_nonempty),
      .pop_ready (issue_pop),
      .pop_data  (issue_queued),
      .count     (issue_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= '0;
      issued_q       <= '0;
    end else if (lookup_load) begin
      lookup_valid_q <= head_valid ? {after_first != '0, 1'b1} : 2'b00;
      if (head_finished) begin
        issued_q <= '0;
      end else if (head_taken) begin
        issued_q <= issued_q | (remaining & ~after_second);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_taken) begin
      for (int lane = 0; lane < 2; lane++) begin
        lookup_q[lane].entry       <= issue_head.entry;
        lookup_q[lane].tag         <= issue_head.tag;
        lookup_q[lane].end_pos     <= issue_head.end_pos;
        lookup_q[lane].class_index <= issue_head.class_index;
      end
      lookup_q[0].record <= issue_head.record[first_slot];
      lookup_q[1].record <= issue_head.record[second_slot];
    end
  end

  assign tracker_cache_valid  = lookup_valid_q;
  assign tracker_cache_lookup = lookup_q;

  // ==========================================================================
  // Entries, match store and reorder writes
  // ==========================================================================

  logic bucket_hit;
  logic scan_error;
  logic entries_tracker_all_busy;

  dmsn_tracker_entries u_entries (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .accept_reserve             (candidate_read),
      .entries_available          (entries_available),
      .allocate_entry             (allocate_entry),
      .row_reserved               (row_valid_s2 && home_s2 && !mark_s2),
      .row_allocate               (row_allocate),
      .row_update                 (row_update),
      .row_entry                  (row_entry),
      .row_records                (records_s2),
      .row_walk                   (walk_continue_s2),
      .row_chain_error            (chain_error_s2),
      .row_context                (context_s2),
      .walk_read_valid            (walk_grant),
      .walk_read_entry            (walk_head.entry),
      .walk_read_context          (walk_info_s1),
      .immediate_push             (immediate_push),
      .immediate_write            (immediate_write),
      .immediate_count            (immediate_count),
      .compare_tracker_result     (compare_tracker_result),
      .tracker_release_valid      (tracker_release_valid),
      .tracker_release_write      (tracker_release_write),
      .release_tracker_drain_valid(release_tracker_drain_valid),
      .release_tracker_drain_entry(release_tracker_drain_entry),
      .release_tracker_drain_pair (release_tracker_drain_pair),
      .tracker_release_drain_sig  (tracker_release_drain_sig),
      .release_tracker_free_valid (release_tracker_free_valid),
      .release_tracker_free_entry (release_tracker_free_entry),
      .bucket_hit                 (bucket_hit),
      .scan_error                 (scan_error),
      .entries_tracker_all_busy   (entries_tracker_all_busy)
  );

  // ==========================================================================
  // Counters and causes
  // ==========================================================================

  logic [1:0] records_fetched;

  assign records_fetched = cache_tracker_ready
                         ? (2'(tracker_cache_valid[0]) + 2'(tracker_cache_valid[1])) : 2'd0;

  always_comb begin
    tracker_counts                        = '0;
    tracker_counts[COUNT_BUCKET_HITS]     = COUNT_STEP_BITS'(bucket_hit);
    tracker_counts[COUNT_RECORDS_FETCHED] = COUNT_STEP_BITS'(records_fetched);
    tracker_counts[COUNT_SCAN_ERRORS]     = COUNT_STEP_BITS'(scan_error);
    tracker_causes                        = '0;
    tracker_causes[CAUSE_SCAN_ERROR]      = scan_error;
  end

endmodule
