// ============================================================================
// dmsn_tracker_entries.sv : tracker entries, match store and reorder writes
// ============================================================================

module dmsn_tracker_entries
  import dmsn_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  accept_reserve,
    output logic                                  entries_available,
    output entry_t                                allocate_entry,
    input  logic                                  row_reserved,
    input  logic                                  row_allocate,
    input  logic                                  row_update,
    input  entry_t                                row_entry,
    input  logic            [$clog2(SLOTS+1)-1:0] row_records,
    input  logic                                  row_walk,
    input  logic                                  row_chain_error,
    input  candidate_t                            row_context,
    input  logic                                  walk_read_valid,
    input  entry_t                                walk_read_entry,
    output candidate_t                            walk_read_context,
    input  logic                                  immediate_push,
    input  reorder_write_t                        immediate_write,
    output logic            [                3:0] immediate_count,
    input  compare_result_t [                1:0] compare_tracker_result,
    output logic                                  tracker_release_valid,
    output reorder_write_t                        tracker_release_write,
    input  logic                                  release_tracker_drain_valid,
    input  entry_t                                release_tracker_drain_entry,
    input  logic            [                2:0] release_tracker_drain_pair,
    output sig_t            [                1:0] tracker_release_drain_sig,
    input  logic                                  release_tracker_free_valid,
    input  entry_t                                release_tracker_free_entry,
    output logic                                  bucket_hit,
    output logic                                  scan_error,

    // Observed by the bound checkers
    output logic entries_tracker_all_busy
);

  // ==========================================================================
  // Sizes and local types
  // ==========================================================================

  localparam int OUTSTANDING_BITS = $clog2(SLOTS * 256 + 1);
  localparam int PAIRS = REPORT_CAP / 2;
  localparam int PAIR_BITS = $clog2(PAIRS);
  localparam int STORE_DEPTH = TRACKER_ENTRIES * PAIRS;
  localparam int STORE_BITS = $clog2(STORE_DEPTH);
  localparam int BANKS = 4;
  localparam int IMMEDIATE_DEPTH = 8;
  localparam logic [$clog2(IMMEDIATE_DEPTH+1)-1:0] IMMEDIATE_DEEP = 4;
  localparam logic [2:0] IMMEDIATE_PATIENCE = 3'd4;
  localparam int AVAILABLE_BITS = TRACKER_BITS + 2;

  localparam match_count_t CAP = match_count_t'(REPORT_CAP);
  localparam match_count_t SATURATED = match_count_t'(REPORT_CAP + 1);

  typedef logic [OUTSTANDING_BITS-1:0] outstanding_t;
  typedef logic [1:0] bank_t;
  typedef logic [STORE_BITS-1:0] store_address_t;

  localparam logic [1:0] ENTRY_FREE = 2'd0;
  localparam logic [1:0] ENTRY_ACTIVE = 2'd1;
  localparam logic [1:0] ENTRY_DONE = 2'd2;
  localparam logic [1:0] ENTRY_DRAIN = 2'd3;

  function automatic entry_t first_entry(input logic [TRACKER_ENTRIES-1:0] mask);
    entry_t index;
    index = '0;
    for (int e = TRACKER_ENTRIES - 1; e >= 0; e--) begin
      if (mask[e]) begin
        index = entry_t'(unsigned'(e));
      end
    end
    return index;
  endfunction

  // ==========================================================================
  // Entry state
  // ==========================================================================

  logic         [TRACKER_ENTRIES-1:0][1:0] state_q;
  outstanding_t [TRACKER_ENTRIES-1:0]      outstanding_q;
  logic         [TRACKER_ENTRIES-1:0]      walk_q;
  logic         [TRACKER_ENTRIES-1:0]      error_q;
  logic         [TRACKER_ENTRIES-1:0]      agreed_q;
  logic         [TRACKER_ENTRIES-1:0]      overflow_q;
  match_count_t [TRACKER_ENTRIES-1:0]      lane_count_q     [2];

  logic         [TRACKER_ENTRIES-1:0]      free_now;
  logic         [TRACKER_ENTRIES-1:0]      free_other;
  logic         [TRACKER_ENTRIES-1:0]      done_vector;
  logic         [ AVAILABLE_BITS-1:0]      available_q;
  entry_t                                  allocate_entry_q;
  logic                                    pick;
  entry_t                                  pick_entry;
  logic                                    write_free;
  entry_t                                  write_entry_q;
  match_count_t                            pick_count;

  // ==========================================================================
  // Result lanes and match positions
  // ==========================================================================

  logic         [                1:0]      result_hit;
  logic         [                1:0]      result_store;
  logic         [                1:0]      result_overflow;
  match_count_t [                1:0]      result_position;
  logic                                    lanes_same_entry;

  assign lanes_same_entry = compare_tracker_result[0].entry == compare_tracker_result[1].entry;

  always_comb begin
    match_count_t [1:0] total;
    for (int lane = 0; lane < 2; lane++) begin
      result_hit[lane] = compare_tracker_result[lane].valid && compare_tracker_result[lane].match;
      result_position[lane] = lane_count_q[lane][compare_tracker_result[lane].entry];
      total[lane] = lane_count_q[0][compare_tracker_result[lane].entry]
                  + lane_count_q[1][compare_tracker_result[lane].entry];
    end

    // Lane 1 counts lane 0's match of the same entry in this cycle
    result_store[0]    = result_hit[0] && (total[0] < CAP);
    result_overflow[0] = result_hit[0] && !(total[0] < CAP);
    if (lanes_same_entry && result_store[0]) begin
      total[1] = total[1] + 1'b1;
    end
    result_store[1]    = result_hit[1] && (total[1] < CAP);
    result_overflow[1] = result_hit[1] && !(total[1] < CAP);
  end

  // ==========================================================================
  // Per-entry update
  // ==========================================================================

  for (genvar e = 0; e < TRACKER_ENTRIES; e++) begin : g_entry
    logic               allocate_here;
    logic               update_here;
    logic         [1:0] result_here;
    outstanding_t       outstanding_next;
    logic               walk_next;
    logic               picked_here;
    logic               released_here;

    assign allocate_here = row_allocate && (allocate_entry_q == entry_t'(e));
    assign update_here = row_update && !row_allocate && (row_entry == entry_t'(e));
    assign picked_here = pick && (pick_entry == entry_t'(e));
    assign released_here = (release_tracker_free_valid
                            && (release_tracker_free_entry == entry_t'(e)))
                         || (write_free && (write_entry_q == entry_t'(e)));

    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      assign result_here[lane] = compare_tracker_result[lane].valid
                               && (compare_tracker_result[lane].entry == entry_t'(e));
    end

    always_comb begin
      if (allocate_here) begin
        outstanding_next = outstanding_t'(row_records);
        walk_next        = row_walk;
      end else begin
        outstanding_next = outstanding_q[e]
                         + (update_here ? outstanding_t'(row_records) : '0)
                         - outstanding_t'(result_here[0]) - outstanding_t'(result_here[1]);
        walk_next = update_here ? row_walk : walk_q[e];
      end
    end

    assign free_now[e] = (state_q[e] == ENTRY_FREE);
    assign free_other[e] = free_now[e] && (allocate_entry_q != entry_t'(e));
    assign done_vector[e] = (state_q[e] == ENTRY_DONE);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[e] <= ENTRY_FREE;
      end else begin
        case (state_q[e])
          ENTRY_FREE: begin
            if (allocate_here) begin
              state_q[e] <= ENTRY_ACTIVE;
            end
          end
          ENTRY_ACTIVE: begin
            if ((outstanding_next == '0) && !walk_next) begin
              state_q[e] <= ENTRY_DONE;
            end
          end
          ENTRY_DONE: begin
            if (picked_here) begin
              state_q[e] <= ENTRY_DRAIN;
            end
          end
          ENTRY_DRAIN: begin
            if (released_here) begin
              state_q[e] <= ENTRY_FREE;
            end
          end
          default: state_q[e] <= ENTRY_FREE;
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (allocate_here || update_here || (result_here != '0)) begin
        outstanding_q[e] <= outstanding_next;
        walk_q[e]        <= walk_next;
      end
      if (allocate_here) begin
        error_q[e]         <= row_chain_error;
        agreed_q[e]        <= (row_records != '0);
        overflow_q[e]      <= 1'b0;
        lane_count_q[0][e] <= '0;
        lane_count_q[1][e] <= '0;
      end else begin
        if (update_here || (result_here != '0)) begin
          error_q[e] <= error_q[e] || (update_here && row_chain_error)
                     || (result_here[0] && compare_tracker_result[0].error)
                     || (result_here[1] && compare_tracker_result[1].error);
        end
        if (update_here && (row_records != '0)) begin
          agreed_q[e] <= 1'b1;
        end
        if ((result_here[0] && result_overflow[0]) || (result_here[1] && result_overflow[1])) begin
          overflow_q[e] <= 1'b1;
        end
        for (int lane = 0; lane < 2; lane++) begin
          if (result_here[lane] && result_store[lane]) begin
            lane_count_q[lane][e] <= lane_count_q[lane][e] + 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Free entries and reservations
  // ==========================================================================

  // A candidate reserves an entry when accepted, so allocation never waits.
  // The allocation choice looks only at entries already free, which keeps
  // the pick path off the priority encoder. A reservation reaches stage 2 two
  // cycles after it is taken, so an entry freed since then is in the choice.
  logic unreserve;
  logic released;
  logic [1:0] freed;

  assign unreserve = row_reserved && !row_allocate;
  assign released  = release_tracker_free_valid;
  assign freed     = 2'(released) + 2'(write_free);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      available_q      <= AVAILABLE_BITS'(TRACKER_ENTRIES);
      allocate_entry_q <= '0;
    end else begin
      available_q      <= available_q - AVAILABLE_BITS'(accept_reserve)
                        + AVAILABLE_BITS'(unreserve) + AVAILABLE_BITS'(freed);
      allocate_entry_q <= row_allocate ? first_entry(free_other) : first_entry(free_now);
    end
  end

  assign entries_available = (available_q != '0);
  assign allocate_entry    = allocate_entry_q;

  // ==========================================================================
  // Candidate context
  // ==========================================================================

  logic       [1:0][$bits(candidate_t)-1:0] context_data;
  candidate_t [1:0]                         context_read;

  dmsn_ram_2r1w #(
      .DEPTH(TRACKER_ENTRIES),
      .WIDTH($bits(candidate_t))
  ) u_context (
      .clk          (clk),
      .write_enable (row_allocate),
      .write_address(allocate_entry_q),
      .write_data   (row_context),
      .read_enable  ({pick, walk_read_valid}),
      .read_address ({pick_entry, walk_read_entry}),
      .read_data    (context_data)
  );

  assign context_read[0]   = candidate_t'(context_data[0]);
  assign context_read[1]   = candidate_t'(context_data[1]);

  assign walk_read_context = context_read[0];

  // ==========================================================================
  // Match store
  // ==========================================================================

  // Each lane keeps its own list per entry, split into even and odd
  // positions, so two matches a cycle never share a bank. An entry's
  // matches are lane 0's list followed by lane 1's.
  logic           [    BANKS-1:0] bank_write;
  store_address_t [    BANKS-1:0] bank_write_address;
  sig_t           [    BANKS-1:0] bank_write_data;
  logic                           store_read;
  entry_t                         read_entry;
  logic           [PAIR_BITS-1:0] read_pair;
  match_count_t                   read_split;
  store_address_t [    BANKS-1:0] bank_read_address;
  sig_t           [    BANKS-1:0] bank_read_data;
  bank_t          [          1:0] item_bank;
  store_address_t [          1:0] item_address;
  bank_t          [          1:0] item_bank_q;

  always_comb begin
    bank_write         = '0;
    bank_write_address = '0;
    bank_write_data    = '0;
    for (int lane = 0; lane < 2; lane++) begin
      for (int parity = 0; parity < 2; parity++) begin
        if (result_position[lane][0] == parity[0]) begin
          bank_write[2*lane+parity] = result_store[lane];
          bank_write_address[2*lane+parity] = {
            compare_tracker_result[lane].entry, result_position[lane][PAIR_BITS:1]
          };
          bank_write_data[2*lane+parity] = compare_tracker_result[lane].sig;
        end
      end
    end
  end

  // Drains take the read ports ahead of reorder writes
  assign store_read = release_tracker_drain_valid || pick;
  assign read_entry = release_tracker_drain_valid ? release_tracker_drain_entry : pick_entry;
  assign read_pair  = release_tracker_drain_valid ? release_tracker_drain_pair : '0;
  assign read_split = lane_count_q[0][read_entry];

  always_comb begin
    match_count_t               item;
    logic         [PAIR_BITS:0] position;
    logic                       lane;
    for (int i = 0; i < 2; i++) begin
      item            = match_count_t'({read_pair, 1'(i)});
      lane            = !(item < read_split);
      position        = (PAIR_BITS + 1)'(lane ? item - read_split : item);
      item_bank[i]    = {lane, position[0]};
      item_address[i] = {read_entry, position[PAIR_BITS:1]};
    end
  end

  // The first two matches of an entry always sit at its pair 0 in every bank
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      if (!release_tracker_drain_valid) begin
        bank_read_address[b] = {pick_entry, PAIR_BITS'(0)};
      end else if (item_bank[0] == bank_t'(b)) begin
        bank_read_address[b] = item_address[0];
      end else begin
        bank_read_address[b] = item_address[1];
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    dmsn_ram_1r1w #(
        .DEPTH(STORE_DEPTH),
        .WIDTH(SIG_BITS)
    ) u_store (
        .clk          (clk),
        .write_enable (bank_write[b]),
        .write_address(bank_write_address[b]),
        .write_data   (bank_write_data[b]),
        .read_enable  (store_read),
        .read_address (bank_read_address[b]),
        .read_data    (bank_read_data[b])
    );
  end

  always_ff @(posedge clk) begin
    if (store_read) begin
      item_bank_q <= item_bank;
    end
  end

  assign tracker_release_drain_sig[0] = bank_read_data[item_bank_q[0]];
  assign tracker_release_drain_sig[1] = bank_read_data[item_bank_q[1]];

  // ==========================================================================
  // Reorder writes
  // ==========================================================================

  logic                                           immediate_room;
  logic                                           immediate_turn;
  logic           [                          2:0] immediate_wait_q;
  logic                                           immediate_nonempty;
  reorder_write_t                                 immediate_head;
  logic                                           immediate_pop;
  logic                                           immediate_direct;
  logic                                           immediate_queue;
  logic           [$clog2(IMMEDIATE_DEPTH+1)-1:0] immediate_fill;
  logic                                           prefer_entry_q;
  entry_t                                         pointer_q;
  logic           [          TRACKER_ENTRIES-1:0] done_upper;
  logic                                           write_valid_q;
  match_count_t                                   write_count_q;
  logic                                           write_error_q;
  reorder_write_t                                 entry_write;
  logic                                           release_valid_q;
  reorder_write_t                                 release_write_q;

  dmsn_fifo #(
      .WIDTH($bits(reorder_write_t)),
      .DEPTH(IMMEDIATE_DEPTH)
  ) u_immediate_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(immediate_queue),
      .push_ready(immediate_room),
      .push_data (immediate_write),
      .pop_valid (immediate_nonempty),
      .pop_ready (immediate_pop),
      .pop_data  (immediate_head),
      .count     (immediate_fill)
  );

  assign immediate_count = immediate_fill;
  assign immediate_turn = (immediate_fill >= IMMEDIATE_DEEP) || (immediate_wait_q == IMMEDIATE_PATIENCE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      immediate_wait_q <= '0;
    end else if (immediate_pop || !immediate_nonempty) begin
      immediate_wait_q <= '0;
    end else if (immediate_wait_q != IMMEDIATE_PATIENCE) begin
      immediate_wait_q <= immediate_wait_q + 1'b1;
    end
  end

  // Round-robin pick of a finished entry
  always_comb begin
    for (int e = 0; e < TRACKER_ENTRIES; e++) begin
      done_upper[e] = done_vector[e] && (entry_t'(unsigned'(e)) >= pointer_q);
    end
  end

  // A finished entry goes ahead of the immediate writes, which belong to
  // younger candidates as a rule, so the oldest reorder slots are written
  // first. The two alternate once the queue is deep or its head has waited.
  assign pick       = (done_vector != '0) && !release_tracker_drain_valid
                    && (!immediate_nonempty || prefer_entry_q || !immediate_turn);
  assign pick_entry = (done_upper != '0) ? first_entry(done_upper) : first_entry(done_vector);
  assign pick_count = overflow_q[pick_entry] ? SATURATED
                    : lane_count_q[0][pick_entry] + lane_count_q[1][pick_entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q  <= 1'b0;
      prefer_entry_q <= 1'b0;
      pointer_q      <= '0;
    end else begin
      write_valid_q <= pick;
      if (pick) begin
        prefer_entry_q <= 1'b0;
        pointer_q      <= pick_entry + 1'b1;
      end else if (immediate_pop) begin
        prefer_entry_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      write_entry_q <= pick_entry;
      write_count_q <= pick_count;
      write_error_q <= error_q[pick_entry];
    end
  end

  always_comb begin
    entry_write = '0;
    entry_write.slot = context_read[1].slot;
    entry_write.last = context_read[1].last;
    entry_write.tag = context_read[1].tag;
    entry_write.end_pos = context_read[1].end_pos;
    entry_write.scan_error = write_error_q;
    entry_write.match_count = write_count_q;
    entry_write.sig[0] = (write_count_q >= match_count_t'(1)) ? bank_read_data[item_bank_q[0]] : '0;
    entry_write.sig[1] = (write_count_q >= match_count_t'(2)) ? bank_read_data[item_bank_q[1]] : '0;
    entry_write.entry = write_entry_q;
  end

  // An immediate write skips the empty queue when the register is free
  assign immediate_pop    = immediate_nonempty && !write_valid_q;
  assign immediate_direct = immediate_push && !immediate_nonempty && !write_valid_q;
  assign immediate_queue  = immediate_push && !immediate_direct;
  assign write_free       = write_valid_q && (write_count_q <= match_count_t'(2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= write_valid_q || immediate_pop || immediate_direct;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid_q || immediate_pop || immediate_direct) begin
      if (write_valid_q) begin
        release_write_q <= entry_write;
      end else if (immediate_nonempty) begin
        release_write_q <= immediate_head;
      end else begin
        release_write_q <= immediate_write;
      end
    end
  end

  assign tracker_release_valid = release_valid_q;
  assign tracker_release_write = release_write_q;

  // ==========================================================================
  // Counter events
  // ==========================================================================

  assign bucket_hit = (row_allocate && (row_records != '0))
                    || (row_update && !row_allocate && (row_records != '0) && !agreed_q[row_entry]);
  assign scan_error = release_valid_q && !release_write_q.mark && release_write_q.scan_error;

  // Checker observation
  assign entries_tracker_all_busy = (free_now == '0);

endmodule
