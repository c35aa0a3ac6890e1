// ============================================================================
// dmsn_reorder.sv : reorder buffer, match drain and report slots
// ============================================================================

module dmsn_reorder
  import dmsn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Reorder writes
    input logic           tracker_release_valid,
    input reorder_write_t tracker_release_write,

    // Match drain and entry free
    output logic         release_tracker_drain_valid,
    output entry_t       release_tracker_drain_entry,
    output logic   [2:0] release_tracker_drain_pair,
    input  sig_t   [1:0] tracker_release_drain_sig,
    output logic         release_tracker_free_valid,
    output entry_t       release_tracker_free_entry,

    // Slot credit
    output logic release_collector_free,

    // Report slot towards egress
    output logic                        reorder_egress_report_valid,
    output logic [MATCH_COUNT_BITS-1:0] reorder_egress_report_count,
    output logic                        reorder_egress_report_overflow,
    output logic                        reorder_egress_report_scan_error,
    output logic                        reorder_egress_report_raised,
    output tag_t                        reorder_egress_report_tag,
    output sig_t [      REPORT_CAP-1:0] reorder_egress_report_sig,
    output pos_t [      REPORT_CAP-1:0] reorder_egress_report_end,
    input  logic                        egress_reorder_report_done
);

  localparam int PREFETCH_DEPTH = 4;
  localparam int PREFETCH_COUNT_BITS = $clog2(PREFETCH_DEPTH + 1);
  localparam int PAIR_BITS = 3;
  localparam int REPORT_SLOTS = 2;
  localparam logic [PREFETCH_COUNT_BITS-1:0] PREFETCH_FULL = PREFETCH_COUNT_BITS'(PREFETCH_DEPTH);
  localparam match_count_t KEPT_LIMIT = MATCH_COUNT_BITS'(REPORT_CAP);
  localparam match_count_t WRITTEN_MATCHES = MATCH_COUNT_BITS'(2'd2);
  localparam logic [MATCH_COUNT_BITS:0] REPORT_FULL = (MATCH_COUNT_BITS + 1)'(REPORT_CAP);

  typedef struct packed {
    logic         last;
    logic         raised;
    tag_t         tag;
    pos_t         end_pos;
    logic         scan_error;
    match_count_t match_count;
    sig_t [1:0]   sig;
    entry_t       entry;
  } slot_data_t;

  typedef struct packed {
    slot_index_t slot;
    slot_data_t  data;
  } prefetch_t;

  // One report update: up to two matches at one end offset
  typedef struct packed {
    logic       drain;
    logic [1:0] count;
    sig_t [1:0] sig;
    pos_t       end_pos;
    logic       more;
    logic       scan_error;
    logic       raised;
    logic       free;
    entry_t     entry;
    logic       close;
    tag_t       tag;
  } report_op_t;

  localparam int SLOT_DATA_BITS = $bits(slot_data_t);
  localparam int PREFETCH_BITS = $bits(prefetch_t);

  // ==========================================================================
  // Slot RAM and valid bits
  // ==========================================================================

  slot_data_t                            write_data;
  logic        [    REORDER_ENTRIES-1:0] slot_valid_q;
  logic        [    REORDER_ENTRIES-1:0] slot_valid_next;
  slot_index_t                           fetch_slot_q;
  logic                                  fetch;
  logic                                  fetch_s1_q;
  logic        [PREFETCH_COUNT_BITS-1:0] prefetch_used;
  logic        [PREFETCH_COUNT_BITS-1:0] prefetch_count;
  slot_index_t                           fetch_slot_s1_q;
  logic        [     SLOT_DATA_BITS-1:0] read_data;

  // A bare mark only closes its packet's report
  assign write_data = '{
          last: tracker_release_write.last,
          raised: !tracker_release_write.mark,
          tag: tracker_release_write.tag,
          end_pos: tracker_release_write.end_pos,
          scan_error: tracker_release_write.scan_error,
          match_count: tracker_release_write.mark ? '0 : tracker_release_write.match_count,
          sig: tracker_release_write.sig,
          entry: tracker_release_write.entry
      };

  dmsn_ram_1r1w #(
      .DEPTH(REORDER_ENTRIES),
      .WIDTH(SLOT_DATA_BITS)
  ) u_slot_ram (
      .clk          (clk),
      .write_enable (tracker_release_valid),
      .write_address(tracker_release_write.slot),
      .write_data   (write_data),
      .read_enable  (fetch),
      .read_address (fetch_slot_q),
      .read_data    (read_data)
  );

  // Read-ahead keeps the prefetch queue topped up, so a valid head slot
  // retires every cycle despite the RAM read latency.
  assign fetch = slot_valid_q[fetch_slot_q] && (prefetch_used < PREFETCH_FULL);
  assign prefetch_used = prefetch_count + PREFETCH_COUNT_BITS'(fetch_s1_q);

  always_comb begin
    slot_valid_next = slot_valid_q;
    if (tracker_release_valid) begin
      slot_valid_next[tracker_release_write.slot] = 1'b1;
    end
    if (fetch) begin
      slot_valid_next[fetch_slot_q] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else if (tracker_release_valid || fetch) begin
      slot_valid_q <= slot_valid_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_slot_q <= '0;
      fetch_s1_q   <= 1'b0;
    end else begin
      fetch_s1_q <= fetch;
      if (fetch) begin
        fetch_slot_q <= fetch_slot_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch) begin
      fetch_slot_s1_q <= fetch_slot_q;
    end
  end

  // ==========================================================================
  // Prefetch queue
  // ==========================================================================

  // A slot read into an empty queue is retired straight from the RAM, and
  // is queued only when it cannot retire in that cycle.
  prefetch_t fetched;
  prefetch_t queue_head;
  logic      queue_valid;
  logic      bypass;
  prefetch_t head;
  logic      head_valid;
  logic      head_pop;
  logic      prefetch_push;
  logic      prefetch_pop;
  logic      prefetch_push_ready;

  assign fetched = '{slot: fetch_slot_s1_q, data: read_data};
  assign bypass = fetch_s1_q && !queue_valid;
  assign head = bypass ? fetched : queue_head;
  assign head_valid = queue_valid || fetch_s1_q;
  assign prefetch_push = fetch_s1_q && !(bypass && head_pop);
  assign prefetch_pop = queue_valid && head_pop;

  dmsn_fifo #(
      .WIDTH(PREFETCH_BITS),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(prefetch_push),
      .push_ready(prefetch_push_ready),
      .push_data (fetched),
      .pop_valid (queue_valid),
      .pop_ready (prefetch_pop),
      .pop_data  (queue_head),
      .count     (prefetch_count)
  );

  // ==========================================================================
  // Retire
  // ==========================================================================

  logic         [   PAIR_BITS-1:0] pair_q;
  logic         [   PAIR_BITS-1:0] last_pair;
  match_count_t                    kept;
  logic         [   PAIR_BITS-1:0] kept_pairs;
  match_count_t                    pair_base;
  logic         [             1:0] op_count;
  logic                            pair_last;
  logic                            retire_go;
  logic         [REPORT_SLOTS-1:0] report_closed_q;
  logic                            egress_report_q;
  logic                            report_reopen;
  logic                            retire_report_q;
  report_op_t                      retire_op;

  assign kept = (head.data.match_count > KEPT_LIMIT) ? KEPT_LIMIT : head.data.match_count;
  assign kept_pairs = PAIR_BITS'((kept - 1'b1) >> 1);
  assign last_pair = (kept == '0) ? '0 : kept_pairs;
  assign pair_last = (pair_q == last_pair);
  assign pair_base = {1'b0, pair_q, 1'b0};
  assign op_count = (kept == '0) ? 2'd0 : pair_last ? 2'(kept - pair_base) : 2'd2;

  // A slot waits while the report slot it would fill still holds a report
  // that egress has not taken. Egress hands a report slot back in the cycle
  // it copies the report out, and a retire into it may start in that cycle.
  assign report_reopen = egress_reorder_report_done && (egress_report_q == retire_report_q);
  assign retire_go = head_valid && (!report_closed_q[retire_report_q] || report_reopen);
  assign head_pop = retire_go && pair_last;

  // A packet's last slot closes the report with its final pair
  assign retire_op = '{
          drain: (pair_q != '0),
          count: op_count,
          sig: head.data.sig,
          end_pos: head.data.end_pos,
          more: pair_last && (head.data.match_count > KEPT_LIMIT),
          scan_error: head.data.scan_error,
          raised: head.data.raised,
          free: pair_last && (head.data.match_count > WRITTEN_MATCHES),
          entry: head.data.entry,
          close: pair_last && head.data.last,
          tag: head.data.tag
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q <= '0;
    end else if (retire_go) begin
      pair_q <= pair_last ? '0 : pair_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_collector_free <= 1'b0;
    end else begin
      release_collector_free <= head_pop;
    end
  end

  // ==========================================================================
  // Drain pipe
  // ==========================================================================

  // The op that asks for a pair reaches the report update in the cycle the
  // tracker answers, so pair answers and plain slots merge in order.
  logic       [TRACKER_DRAIN_LATENCY:0] op_valid_q;
  report_op_t                           op_q         [TRACKER_DRAIN_LATENCY+1];
  logic       [          PAIR_BITS-1:0] drain_pair_q;
  report_op_t                           update_op;
  logic                                 update_valid;
  sig_t       [                    1:0] update_sig;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= '0;
    end else begin
      op_valid_q <= {op_valid_q[TRACKER_DRAIN_LATENCY-1:0], retire_go};
    end
  end

  always_ff @(posedge clk) begin
    if (retire_go) begin
      op_q[0]      <= retire_op;
      drain_pair_q <= pair_q;
    end
  end

  for (genvar stage = 1; stage <= TRACKER_DRAIN_LATENCY; stage++) begin : g_drain_stage
    always_ff @(posedge clk) begin
      if (op_valid_q[stage-1]) begin
        op_q[stage] <= op_q[stage-1];
      end
    end
  end

  assign release_tracker_drain_valid = op_valid_q[0] && op_q[0].drain;
  assign release_tracker_drain_entry = op_q[0].entry;
  assign release_tracker_drain_pair = drain_pair_q;

  assign update_valid = op_valid_q[TRACKER_DRAIN_LATENCY];
  assign update_op = op_q[TRACKER_DRAIN_LATENCY];
  assign update_sig = update_op.drain ? tracker_release_drain_sig : update_op.sig;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_tracker_free_valid <= 1'b0;
    end else begin
      release_tracker_free_valid <= update_valid && update_op.free;
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid && update_op.free) begin
      release_tracker_free_entry <= update_op.entry;
    end
  end

  // ==========================================================================
  // Report slots
  // ==========================================================================

  logic [    REPORT_SLOTS-1:0]                       report_ready_q;
  logic [    REPORT_SLOTS-1:0][MATCH_COUNT_BITS-1:0] report_count_q;
  logic [    REPORT_SLOTS-1:0]                       report_overflow_q;
  logic [    REPORT_SLOTS-1:0]                       report_error_q;
  logic [    REPORT_SLOTS-1:0]                       report_raised_q;
  tag_t [    REPORT_SLOTS-1:0]                       report_tag_q;
  sig_t [    REPORT_SLOTS-1:0][      REPORT_CAP-1:0] report_sig_q;
  pos_t [    REPORT_SLOTS-1:0][      REPORT_CAP-1:0] report_end_q;
  logic                                              update_report_q;
  logic [MATCH_COUNT_BITS-1:0]                       update_base;
  logic [  MATCH_COUNT_BITS:0]                       update_sum;
  logic [MATCH_COUNT_BITS-1:0]                       update_base_next;
  logic                                              update_close;
  logic                                              retire_close;

  assign update_base = report_count_q[update_report_q];
  assign update_base_next = update_base + 1'b1;
  assign update_sum = {1'b0, update_base} + (MATCH_COUNT_BITS + 1)'(update_op.count);
  assign update_close = update_valid && update_op.close;
  assign retire_close = retire_go && retire_op.close;

  // Slot ownership
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_report_q <= 1'b0;
      update_report_q <= 1'b0;
      egress_report_q <= 1'b0;
      report_closed_q <= '0;
      report_ready_q  <= '0;
    end else begin
      if (egress_reorder_report_done) begin
        egress_report_q <= !egress_report_q;
        report_closed_q[egress_report_q] <= 1'b0;
        report_ready_q[egress_report_q] <= 1'b0;
      end
      if (retire_close) begin
        retire_report_q <= !retire_report_q;
        report_closed_q[retire_report_q] <= 1'b1;
      end
      if (update_close) begin
        update_report_q <= !update_report_q;
        report_ready_q[update_report_q] <= 1'b1;
      end
    end
  end

  // Count and flags, cleared when egress hands the slot back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_count_q    <= '0;
      report_overflow_q <= '0;
      report_error_q    <= '0;
      report_raised_q   <= '0;
    end else begin
      if (update_valid) begin
        report_count_q[update_report_q] <= (update_sum > REPORT_FULL) ?
            MATCH_COUNT_BITS'(REPORT_CAP) : update_sum[MATCH_COUNT_BITS-1:0];
        if (update_op.more || (update_sum > REPORT_FULL)) begin
          report_overflow_q[update_report_q] <= 1'b1;
        end
        if (update_op.scan_error) begin
          report_error_q[update_report_q] <= 1'b1;
        end
        if (update_op.raised) begin
          report_raised_q[update_report_q] <= 1'b1;
        end
      end
      if (egress_reorder_report_done) begin
        report_count_q[egress_report_q]    <= '0;
        report_overflow_q[egress_report_q] <= 1'b0;
        report_error_q[egress_report_q]    <= 1'b0;
        report_raised_q[egress_report_q]   <= 1'b0;
      end
    end
  end

  // Match entries
  for (genvar slot = 0; slot < REPORT_SLOTS; slot++) begin : g_report
    localparam logic SLOT_BIT = 1'(slot);

    for (genvar index = 0; index < REPORT_CAP; index++) begin : g_entry
      localparam match_count_t INDEX = MATCH_COUNT_BITS'(index);
      logic write_first;
      logic write_second;

      assign write_first = update_valid && (update_report_q == SLOT_BIT)
          && (update_op.count != 2'd0) && (update_base == INDEX);
      assign write_second = update_valid && (update_report_q == SLOT_BIT)
          && (update_op.count == 2'd2) && (update_base_next == INDEX);

      always_ff @(posedge clk) begin
        if (write_first || write_second) begin
          report_sig_q[slot][index] <= write_first ? update_sig[0] : update_sig[1];
          report_end_q[slot][index] <= update_op.end_pos;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (update_close && (update_report_q == SLOT_BIT)) begin
        report_tag_q[slot] <= update_op.tag;
      end
    end
  end

  assign reorder_egress_report_valid = report_ready_q[egress_report_q];
  assign reorder_egress_report_count = report_count_q[egress_report_q];
  assign reorder_egress_report_overflow = report_overflow_q[egress_report_q];
  assign reorder_egress_report_scan_error = report_error_q[egress_report_q];
  assign reorder_egress_report_raised = report_raised_q[egress_report_q];
  assign reorder_egress_report_tag = report_tag_q[egress_report_q];
  assign reorder_egress_report_sig = report_sig_q[egress_report_q];
  assign reorder_egress_report_end = report_end_q[egress_report_q];

endmodule
