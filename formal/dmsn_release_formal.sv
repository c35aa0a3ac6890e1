// ============================================================================
// dmsn_release_formal.sv : retire order, report and output order properties
// ============================================================================

module dmsn_release_formal
  import dmsn_pkg::*;
#(
    parameter int RETIRE_BOUND = 4096,
    parameter int REPORT_BOUND = 4096,
    parameter int SLOT_DATA_BITS = 2 + TAG_BITS + POS_BITS + 1 + MATCH_COUNT_BITS + 2 * SIG_BITS
                                 + TRACKER_BITS,
    parameter int PREFETCH_BITS = REORDER_BITS + SLOT_DATA_BITS,
    parameter int OUT_BEAT_BITS = BEAT_BITS + BEAT_BYTES + 1 + TUSER_OUT_BITS + BEAT_COUNT_BITS,
    parameter bit CHECK_SLOT_RAM = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic tracker_release_valid,
    input reorder_write_t tracker_release_write,
    input logic release_tracker_drain_valid,
    input entry_t release_tracker_drain_entry,
    input logic [2:0] release_tracker_drain_pair,
    input logic release_tracker_free_valid,
    input entry_t release_tracker_free_entry,
    input logic reorder_egress_report_valid,
    input match_count_t reorder_egress_report_count,
    input logic reorder_egress_report_overflow,
    input tag_t reorder_egress_report_tag,
    input logic egress_reorder_report_done,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic m_axis_tlast,
    input tuser_out_t m_axis_tuser,
    input logic head_pop,
    input slot_index_t head_slot,
    input logic update_valid,
    input logic update_report,
    input logic [1:0] report_ready,
    input logic capture,
    input tag_t capture_tag,
    input tuser_in_t capture_user,
    input logic report_setup,
    input tag_t head_tag,
    input logic [REORDER_ENTRIES-1:0] slot_valid,
    input slot_index_t fetch_slot,
    input logic fetch_pending,
    input slot_index_t fetch_pending_slot,
    input logic [SLOT_DATA_BITS-1:0] fetch_data,
    input logic [2:0] prefetch_count,
    input logic [1:0] prefetch_read,
    input logic [1:0] prefetch_write,
    input logic [PREFETCH_BITS-1:0] prefetch_item[4],
    input logic head_valid,
    input logic [2:0] head_pair,
    input logic [1:0] op_valid,
    input logic [1:0] op_free,
    input entry_t [1:0] op_entry,
    input logic [1:0][1:0] op_count,
    input logic [1:0] op_more,
    input logic [1:0] op_close,
    input tag_t [1:0] op_tag,
    input logic [1:0] report_closed,
    input logic retire_report,
    input logic egress_report,
    input match_count_t [1:0] report_count,
    input logic [1:0] report_overflow,
    input tag_t [1:0] report_tag,
    input logic egress_head_valid,
    input logic egress_ended,
    input logic report_active,
    input tuser_in_t head_user,
    input tuser_in_t report_user,
    input logic [2:0] pipe_valid,
    input logic [2:0] pipe_last,
    input tuser_out_t [2:0] pipe_user,
    input logic [3:0] out_count,
    input logic [2:0] out_read,
    input logic [2:0] out_write,
    input logic [OUT_BEAT_BITS-1:0] out_item[8],
    input logic [3:0] out_credit,
    input logic [SLOT_DATA_BITS-1:0] slot_memory[REORDER_ENTRIES]
);

  localparam int SUM_BITS = MATCH_COUNT_BITS + 1;
  localparam logic [SUM_BITS:0] SUM_CAP = (SUM_BITS + 1)'(REPORT_CAP);
  localparam logic [SUM_BITS:0] SUM_SATURATED = (SUM_BITS + 1)'(REPORT_CAP + 1);
  localparam int PAIR_BITS = 3;
  localparam match_count_t CAP = match_count_t'(REPORT_CAP);
  localparam int EXPECT_DEPTH = 4;
  localparam int RETIRE_AGE_BITS = $clog2(RETIRE_BOUND + 1);
  localparam int REPORT_AGE_BITS = $clog2(REPORT_BOUND + 1);
  localparam logic [RETIRE_AGE_BITS-1:0] RETIRE_LIMIT = RETIRE_AGE_BITS'(RETIRE_BOUND);
  localparam logic [REPORT_AGE_BITS-1:0] REPORT_LIMIT = REPORT_AGE_BITS'(REPORT_BOUND);

  typedef struct packed {
    tag_t         tag;
    match_count_t count;
    logic         overflow;
  } expect_t;

  // Copies of the reorder buffer's slot and prefetch layouts
  typedef struct packed {
    logic         last;
    logic         raised;
    tag_t         tag;
    pos_t         end_pos;
    logic         scan_error;
    match_count_t match_count;
    sig_t [1:0]   sig;
    entry_t       entry;
  } slot_copy_t;

  typedef struct packed {
    slot_index_t slot;
    slot_copy_t  data;
  } prefetch_copy_t;

  // Copy of the output queue's beat layout
  typedef struct packed {
    beat_data_t                 data;
    logic [BEAT_BYTES-1:0]      keep;
    logic                       last;
    tuser_out_t                 user;
    logic [BEAT_COUNT_BITS-1:0] bytes;
  } beat_copy_t;

  // ==========================================================================
  // Ghost slots, in slot order
  // ==========================================================================

  slot_index_t                        write_slot;
  logic         [REORDER_ENTRIES-1:0] written_q;
  match_count_t [REORDER_ENTRIES-1:0] slot_count_q;
  logic         [REORDER_ENTRIES-1:0] slot_last_q;
  tag_t         [REORDER_ENTRIES-1:0] slot_tag_q;
  entry_t       [REORDER_ENTRIES-1:0] slot_entry_q;
  slot_index_t                        retire_q;
  match_count_t                       retire_count;
  match_count_t                       retire_kept;

  assign write_slot   = tracker_release_write.slot;
  assign retire_count = slot_count_q[retire_q];
  assign retire_kept  = (retire_count > CAP) ? CAP : retire_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      retire_q  <= '0;
    end else begin
      if (head_pop) begin
        written_q[retire_q] <= 1'b0;
        retire_q            <= retire_q + 1'b1;
      end
      if (tracker_release_valid) begin
        written_q[write_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tracker_release_valid) begin
      slot_count_q[write_slot] <= tracker_release_write.mark ? '0
                                                             : tracker_release_write.match_count;
      slot_last_q[write_slot] <= tracker_release_write.last;
      slot_tag_q[write_slot] <= tracker_release_write.tag;
      slot_entry_q[write_slot] <= tracker_release_write.entry;
    end
  end

  // ==========================================================================
  // Expected reports, summed over each packet's retired slots
  // ==========================================================================

  logic    [              SUM_BITS-1:0] sum_q;
  logic                                 more_q;
  logic    [                SUM_BITS:0] sum_next;
  expect_t [          EXPECT_DEPTH-1:0] expect_q;
  logic    [$clog2(EXPECT_DEPTH+1)-1:0] expect_count_q;
  logic                                 expect_push;
  expect_t                              expect_item;
  logic    [$clog2(EXPECT_DEPTH+1)-1:0] expect_tail;

  assign sum_next = {1'b0, sum_q} + (SUM_BITS + 1)'(retire_kept);
  assign expect_push = head_pop && slot_last_q[retire_q];
  assign expect_tail = egress_reorder_report_done ? expect_count_q - 1'b1 : expect_count_q;
  always_comb begin
    expect_item.tag = slot_tag_q[retire_q];
    expect_item.count = (sum_next > SUM_CAP) ? CAP : match_count_t'(sum_next);
    expect_item.overflow = more_q || (retire_count > CAP) || (sum_next > SUM_CAP);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q          <= '0;
      more_q         <= 1'b0;
      expect_count_q <= '0;
    end else begin
      if (head_pop) begin
        if (slot_last_q[retire_q]) begin
          sum_q  <= '0;
          more_q <= 1'b0;
        end else begin
          sum_q  <= (sum_next > SUM_SATURATED) ? SUM_BITS'(SUM_SATURATED) : SUM_BITS'(sum_next);
          more_q <= more_q || (retire_count > CAP);
        end
      end
      if (expect_push && !egress_reorder_report_done) begin
        expect_count_q <= expect_count_q + 1'b1;
      end else if (!expect_push && egress_reorder_report_done) begin
        expect_count_q <= expect_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (egress_reorder_report_done) begin
      for (int i = 0; i < EXPECT_DEPTH - 1; i++) begin
        expect_q[i] <= expect_q[i+1];
      end
    end
    if (expect_push) begin
      expect_q[expect_tail] <= expect_item;
    end
  end

  // ==========================================================================
  // Entries held for drain
  // ==========================================================================

  logic         [TRACKER_ENTRIES-1:0] owed_q;
  entry_t                             head_entry_q;
  match_count_t                       head_kept_q;
  logic                               head_drains_q;
  logic         [      PAIR_BITS-1:0] last_pair;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q        <= '0;
      head_drains_q <= 1'b0;
    end else begin
      head_drains_q <= retire_count > match_count_t'(2);
      if (release_tracker_free_valid) begin
        owed_q[release_tracker_free_entry] <= 1'b0;
      end
      if (head_pop && (retire_count > match_count_t'(2))) begin
        owed_q[slot_entry_q[retire_q]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    head_entry_q <= slot_entry_q[retire_q];
    head_kept_q  <= retire_kept;
  end

  assign last_pair = PAIR_BITS'((head_kept_q - match_count_t'(1)) >> 1);

  // ==========================================================================
  // Output order
  // ==========================================================================

  logic [TAGS-1:0][TAG_BITS-1:0] packet_seq_q;
  tag_t                          capture_next_q;
  tag_t                          out_tag_q;
  logic                          in_report_q;
  logic                          out_pop;

  assign out_pop = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_next_q <= '0;
      out_tag_q      <= '0;
      in_report_q    <= 1'b0;
    end else begin
      if (capture) begin
        capture_next_q <= capture_next_q + 1'b1;
      end
      if (out_pop && m_axis_tlast) begin
        out_tag_q   <= out_tag_q + 1'b1;
        in_report_q <= 1'b0;
      end else if (out_pop && m_axis_tuser.report) begin
        in_report_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      packet_seq_q[capture_tag] <= capture_user.seq[TAG_BITS-1:0];
    end
  end

  // ==========================================================================
  // Property terms
  // ==========================================================================

  logic retire_ok;
  logic write_ok;
  logic report_ok;
  logic report_slot_ok;
  logic drain_ok;
  logic free_ok;
  logic capture_ok;
  logic setup_ok;
  logic beat_ok;

  // Each slot is written once and retired once, in slot order
  assign write_ok = !tracker_release_valid || !written_q[write_slot];
  assign retire_ok = !head_pop || ((head_slot == retire_q) && written_q[retire_q]);

  // Reports leave in packet order with every kept match counted
  assign report_ok = !egress_reorder_report_done
      || (reorder_egress_report_valid && (expect_count_q != '0)
          && (reorder_egress_report_tag == expect_q[0].tag)
          && (reorder_egress_report_count == expect_q[0].count)
          && (reorder_egress_report_overflow == expect_q[0].overflow));

  // A report slot waiting for egress is never written
  assign report_slot_ok = !update_valid || !report_ready[update_report];

  // Drains ask only for the head's later pairs, and each held entry is freed once
  assign drain_ok = !release_tracker_drain_valid
      || (head_drains_q && (release_tracker_drain_entry == head_entry_q)
          && (release_tracker_drain_pair != '0) && (release_tracker_drain_pair <= last_pair));
  assign free_ok = !release_tracker_free_valid || owed_q[release_tracker_free_entry];

  // Packets are captured in tag order and get their own report
  assign capture_ok = !capture || (capture_tag == capture_next_q);
  assign setup_ok = !report_setup || (reorder_egress_report_tag == head_tag);

  // Every beat belongs to the oldest packet, and payload never follows report
  assign beat_ok = !m_axis_tvalid
      || ((m_axis_tuser.fields.seq[TAG_BITS-1:0] == packet_seq_q[out_tag_q])
          && !(in_report_q && !m_axis_tuser.report)
          && !(m_axis_tlast && !m_axis_tuser.report));

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // Slots between the retire pointer and the fetch pointer are in the
  // prefetch queue or in the RAM read, in slot order. Every other written
  // slot still has its valid bit. These terms close the induction of the
  // slot properties.
  logic       [REORDER_ENTRIES-1:0] slot_state_ok;
  logic       [REORDER_ENTRIES-1:0] stored_ok;
  logic       [                3:0] queue_ok;
  logic                             fetch_ok;
  logic                             pair_ok;
  logic       [TRACKER_ENTRIES-1:0] owed_ok;
  logic       [                3:0] in_fetch;
  slot_copy_t                       fetch_copy;

  function automatic logic holds_slot(input slot_copy_t data, input slot_index_t slot);
    return (data.last == slot_last_q[slot]) && (data.tag == slot_tag_q[slot])
        && (data.match_count == slot_count_q[slot]) && (data.entry == slot_entry_q[slot]);
  endfunction

  assign in_fetch   = 4'(prefetch_count) + 4'(fetch_pending);
  assign fetch_copy = slot_copy_t'(fetch_data);

  for (genvar slot = 0; slot < REORDER_ENTRIES; slot++) begin : g_slot_state
    slot_index_t distance;
    logic        fetched_here;
    assign distance = slot_index_t'(slot) - retire_q;
    assign fetched_here = (REORDER_BITS + 1)'(distance) < (REORDER_BITS + 1)'(in_fetch);
    assign slot_state_ok[slot] = (written_q[slot] == (slot_valid[slot] || fetched_here))
                              && !(slot_valid[slot] && fetched_here);
    // The slot RAM is read only where it is built from flops
    assign stored_ok[slot] = !CHECK_SLOT_RAM || !slot_valid[slot] || holds_slot(
        slot_copy_t'(slot_memory[slot]), slot_index_t'(slot)
    );
  end

  for (genvar item = 0; item < 4; item++) begin : g_queue
    prefetch_copy_t entry;
    assign entry = prefetch_copy_t'(prefetch_item[2'(prefetch_read+2'(item))]);
    assign queue_ok[item] = !(3'(item) < prefetch_count)
        || ((entry.slot == retire_q + slot_index_t'(item)) && holds_slot(
        entry.data, entry.slot
    ));
  end

  assign fetch_ok = (in_fetch <= 4'd4) && (fetch_slot == retire_q + slot_index_t'(in_fetch))
      && (prefetch_write == prefetch_read + 2'(prefetch_count))
      && (!fetch_pending || ((fetch_pending_slot == retire_q + slot_index_t'(prefetch_count))
                             && holds_slot(
      fetch_copy, fetch_pending_slot
  )));

  // The pair being retired lies within the head's kept matches
  assign pair_ok = head_valid ? (head_pair <= PAIR_BITS'(retire_kept == '0 ? '0
                                                          : (retire_kept - 1'b1) >> 1))
                              : (head_pair == '0);

  // A held entry is freed by exactly one op in the drain pipe or the free
  // register
  for (genvar e = 0; e < TRACKER_ENTRIES; e++) begin : g_owed
    localparam entry_t ENTRY = entry_t'(e);
    logic [1:0] claims;
    assign claims = 2'(op_valid[0] && op_free[0] && (op_entry[0] == ENTRY))
                  + 2'(op_valid[1] && op_free[1] && (op_entry[1] == ENTRY))
                  + 2'(release_tracker_free_valid && (release_tracker_free_entry == ENTRY));
    assign owed_ok[e] = (claims == 2'(owed_q[e]));
  end

  // Report slots against the expected reports. Each expected report has a
  // closed report slot, the oldest at the egress pointer. A slot is ready
  // once its closing op has left the drain pipe, and until then the ops
  // still in the pipe complete it. The open slot holds the matches of the
  // retired slots of the open packet and the pairs already sent by the head.
  localparam int ACCUMULATED_BITS = MATCH_COUNT_BITS + 2;

  typedef logic [ACCUMULATED_BITS-1:0] accumulated_t;

  logic         [1:0] op_here     [2];
  accumulated_t [1:0] accumulated;
  logic         [1:0] flagged;
  logic         [1:0] closing;
  tag_t         [1:0] closing_tag;
  logic               reports_ok;
  accumulated_t       open_sum;

  // The older op is in stage 1, and an op behind a closing op fills the
  // other slot
  always_comb begin
    for (int r = 0; r < 2; r++) begin
      op_here[r][1] = op_valid[1] && (update_report == 1'(r));
      op_here[r][0] = op_valid[0] && ((update_report ^ (op_valid[1] && op_close[1])) == 1'(r));
      accumulated[r] = accumulated_t'(report_count[r]);
      flagged[r] = report_overflow[r];
      closing[r] = 1'b0;
      closing_tag[r] = '0;
      for (int stage = 0; stage < 2; stage++) begin
        if (op_here[r][stage]) begin
          accumulated[r] = accumulated[r] + accumulated_t'(op_count[stage]);
          flagged[r] = flagged[r] || op_more[stage];
          if (op_close[stage]) begin
            closing[r] = 1'b1;
            closing_tag[r] = op_tag[stage];
          end
        end
      end
      flagged[r] = flagged[r] || (accumulated[r] > accumulated_t'(REPORT_CAP));
    end
  end

  function automatic match_count_t capped(input accumulated_t total);
    return (total > accumulated_t'(REPORT_CAP)) ? CAP : match_count_t'(total);
  endfunction

  assign open_sum = accumulated_t'(sum_q) + accumulated_t'({head_pair, 1'b0});

  always_comb begin
    logic open_slot;
    reports_ok = (expect_count_q <= 2)
        && (retire_report == (egress_report ^ expect_count_q[0]))
        && (report_closed[egress_report] == (expect_count_q != '0))
        && (report_closed[!egress_report] == (expect_count_q == 2))
        && (retire_report == (update_report ^ (op_valid[1] && op_close[1])
                              ^ (op_valid[0] && op_close[0])));
    for (int i = 0; i < 2; i++) begin
      logic slot;
      slot = egress_report ^ 1'(i);
      if (i < expect_count_q) begin
        if (report_ready[slot]) begin
          reports_ok = reports_ok && (op_here[slot] == '0)
              && (report_count[slot] == expect_q[i].count)
              && (report_overflow[slot] == expect_q[i].overflow)
              && (report_tag[slot] == expect_q[i].tag);
        end else begin
          reports_ok = reports_ok && closing[slot] &&
              (capped(accumulated[slot]) == expect_q[i].count) &&
              (flagged[slot] == expect_q[i].overflow) && (closing_tag[slot] == expect_q[i].tag);
        end
      end
    end

    // Open slot, or with two reports waiting no retire at all
    open_slot = retire_report;
    if (expect_count_q == 2) begin
      reports_ok = reports_ok && (head_pair == '0) && (sum_q == '0) && !more_q;
    end else begin
      reports_ok = reports_ok && !report_ready[open_slot] && !closing[open_slot] &&
          (capped(accumulated[open_slot]) == capped(open_sum)) &&
          (flagged[open_slot] == (more_q || (open_sum > accumulated_t'(REPORT_CAP)))) &&
          (sum_q <= SUM_BITS'(REPORT_CAP + 1));
    end

    // With nothing expected the other slot is idle
    if (expect_count_q == '0) begin
      reports_ok = reports_ok && !report_ready[!open_slot] && (op_here[!open_slot] == '0)
          && (report_count[!open_slot] == '0) && !report_overflow[!open_slot];
    end
  end

  // Reports are handed to egress in tag order. The expected reports carry the
  // tags that follow the reports already handed, and the egress head is the
  // packet whose report is handed next.
  tag_t handed_q;
  logic tags_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed_q <= '0;
    end else if (egress_reorder_report_done) begin
      handed_q <= handed_q + 1'b1;
    end
  end

  always_comb begin
    tags_ok = (capture_next_q == handed_q + tag_t'(egress_head_valid))
        && (!egress_head_valid || (head_tag == handed_q))
        && (capture_tag == capture_next_q - tag_t'(egress_head_valid && !egress_ended));
    for (int i = 0; i < 2; i++) begin
      if (i < expect_count_q) begin
        tags_ok = tags_ok && (expect_q[i].tag == handed_q + tag_t'(i));
      end
    end
  end

  // Beats in the output queue and the read pipe, oldest first, belong to the
  // packets from the oldest unsent one on, each packet's beats ending with
  // its last report beat. The packets captured and not yet sent number at
  // most TAGS, so no live packet's sequence field is overwritten.
  logic [TAG_BITS:0] unsent_q;
  logic              beats_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsent_q <= '0;
    end else if (capture != (out_pop && m_axis_tlast)) begin
      unsent_q <= capture ? unsent_q + 1'b1 : unsent_q - 1'b1;
    end
  end

  always_comb begin
    tag_t                    beat_tag;
    logic                    reporting;
    logic                    trailing;
    logic       [TAG_BITS:0] lasts;
    beat_copy_t              queued;
    beats_ok = (unsent_q <= (TAG_BITS + 1)'(TAGS))
        && (capture_next_q == out_tag_q + tag_t'(unsent_q))
        && (out_count <= 4'd8) && (out_write == out_read + 3'(out_count))
        && (5'(out_credit) + 5'(pipe_valid[0]) + 5'(pipe_valid[1]) + 5'(pipe_valid[2])
            + 5'(out_count) == 5'd8);
    beat_tag = out_tag_q;
    reporting = in_report_q;
    trailing = 1'b0;
    lasts = '0;
    for (int item = 0; item < 11; item++) begin
      logic       present;
      logic       last;
      tuser_out_t user;
      queued = beat_copy_t'(out_item[3'(out_read+3'(item))]);
      if (item < 8) begin
        present = (4'(item) < out_count);
        last    = queued.last;
        user    = queued.user;
      end else begin
        present = pipe_valid[10-item];
        last    = pipe_last[10-item];
        user    = pipe_user[10-item];
      end
      if (present) begin
        beats_ok = beats_ok && (user.fields.seq[TAG_BITS-1:0] == packet_seq_q[beat_tag])
            && !(reporting && !user.report) && !(last && !user.report);
        trailing = !last;
        if (last) begin
          beat_tag  = beat_tag + 1'b1;
          reporting = 1'b0;
          lasts     = lasts + 1'b1;
        end else if (user.report) begin
          reporting = 1'b1;
        end
      end
    end
    beats_ok = beats_ok && (beat_tag == handed_q - tag_t'(report_active))
        && (!reporting || report_active) && (!trailing || report_active || egress_head_valid)
        && (unsent_q == lasts + (TAG_BITS + 1)'(report_active) + (TAG_BITS + 1)'(egress_head_valid))
        && (!report_active || (report_user.seq[TAG_BITS-1:0] == packet_seq_q[beat_tag]))
        && (!egress_head_valid || (head_user.seq[TAG_BITS-1:0] == packet_seq_q[handed_q]));
  end

  // ==========================================================================
  // Progress
  // ==========================================================================

  logic                       head_waiting;
  logic [RETIRE_AGE_BITS-1:0] retire_age_q;
  logic [REPORT_AGE_BITS-1:0] report_age_q;

  assign head_waiting = written_q[retire_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_age_q <= '0;
      report_age_q <= '0;
    end else begin
      if (head_waiting && !head_pop) begin
        retire_age_q <= (retire_age_q == RETIRE_LIMIT) ? retire_age_q : retire_age_q + 1'b1;
      end else begin
        retire_age_q <= '0;
      end
      if ((expect_count_q != '0) && !(out_pop && m_axis_tlast)) begin
        report_age_q <= (report_age_q == REPORT_LIMIT) ? report_age_q : report_age_q + 1'b1;
      end else begin
        report_age_q <= '0;
      end
    end
  end

`ifdef FORMAL

  // ==========================================================================
  // Assertions, formal
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      release_write_once : assert (write_ok);
      release_retire_order : assert (retire_ok);
      release_report_order : assert (report_ok);
      release_report_slot : assert (report_slot_ok);
      release_drain_owned : assert (drain_ok);
      release_free_once : assert (free_ok);
      release_capture_order : assert (capture_ok);
      release_report_packet : assert (setup_ok);
      release_beat_order : assert (beat_ok);
      release_invariant_slots : assert (&slot_state_ok);
      release_invariant_stored : assert (&stored_ok);
      release_invariant_queue : assert (&queue_ok);
      release_invariant_fetch : assert (fetch_ok);
      release_invariant_pair : assert (pair_ok);
      release_invariant_owed : assert (&owed_ok);
      release_invariant_reports : assert (reports_ok);
      release_invariant_tags : assert (tags_ok);
      release_invariant_beats : assert (beats_ok);
`ifdef DMSN_FORMAL_PROGRESS
      release_retire_progress : assert (retire_age_q < RETIRE_LIMIT);
      release_report_progress : assert (report_age_q < REPORT_LIMIT);
      cover_progress_retire : cover ((retire_age_q != '0) && head_pop);
      cover_progress_report : cover ((report_age_q != '0) && out_pop && m_axis_tlast);
`endif
    end
  end
`else

  // ==========================================================================
  // Assertions, simulation
  // ==========================================================================

  release_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) write_ok);

  release_retire_order :
  assert property (@(posedge clk) disable iff (!rst_n) retire_ok);

  release_report_order :
  assert property (@(posedge clk) disable iff (!rst_n) report_ok);

  release_report_slot :
  assert property (@(posedge clk) disable iff (!rst_n) report_slot_ok);

  release_drain_owned :
  assert property (@(posedge clk) disable iff (!rst_n) drain_ok);

  release_free_once :
  assert property (@(posedge clk) disable iff (!rst_n) free_ok);

  release_capture_order :
  assert property (@(posedge clk) disable iff (!rst_n) capture_ok);

  release_report_packet :
  assert property (@(posedge clk) disable iff (!rst_n) setup_ok);

  release_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n) beat_ok);

  release_invariant_slots :
  assert property (@(posedge clk) disable iff (!rst_n) &slot_state_ok);

  release_invariant_stored :
  assert property (@(posedge clk) disable iff (!rst_n) &stored_ok);

  release_invariant_queue :
  assert property (@(posedge clk) disable iff (!rst_n) &queue_ok);

  release_invariant_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_ok);

  release_invariant_pair :
  assert property (@(posedge clk) disable iff (!rst_n) pair_ok);

  release_invariant_owed :
  assert property (@(posedge clk) disable iff (!rst_n) &owed_ok);

  release_invariant_reports :
  assert property (@(posedge clk) disable iff (!rst_n) reports_ok);

  release_invariant_tags :
  assert property (@(posedge clk) disable iff (!rst_n) tags_ok);

  release_invariant_beats :
  assert property (@(posedge clk) disable iff (!rst_n) beats_ok);

  release_retire_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_waiting |-> ##[0:RETIRE_BOUND-1] head_pop);

  release_report_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    (expect_count_q != '0) |-> ##[0:REPORT_BOUND-1] (out_pop && m_axis_tlast));
`endif

endmodule

`ifndef FORMAL
bind dmsn_release dmsn_release_formal u_release_formal (
    .clk(clk),
    .rst_n(rst_n),
    .tracker_release_valid(tracker_release_valid),
    .tracker_release_write(tracker_release_write),
    .release_tracker_drain_valid(release_tracker_drain_valid),
    .release_tracker_drain_entry(release_tracker_drain_entry),
    .release_tracker_drain_pair(release_tracker_drain_pair),
    .release_tracker_free_valid(release_tracker_free_valid),
    .release_tracker_free_entry(release_tracker_free_entry),
    .reorder_egress_report_valid(reorder_egress_report_valid),
    .reorder_egress_report_count(reorder_egress_report_count),
    .reorder_egress_report_overflow(reorder_egress_report_overflow),
    .reorder_egress_report_tag(reorder_egress_report_tag),
    .egress_reorder_report_done(egress_reorder_report_done),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast),
    .m_axis_tuser(m_axis_tuser),
    .head_pop(u_reorder.head_pop),
    .head_slot(u_reorder.head.slot),
    .update_valid(u_reorder.update_valid),
    .update_report(u_reorder.update_report_q),
    .report_ready(u_reorder.report_ready_q),
    .capture(u_egress.capture),
    .capture_tag(u_egress.info_tag_q),
    .capture_user(history_release_info.info.user),
    .report_setup(u_egress.report_setup),
    .head_tag(u_egress.head_tag_q),
    .slot_valid(u_reorder.slot_valid_q),
    .fetch_slot(u_reorder.fetch_slot_q),
    .fetch_pending(u_reorder.fetch_s1_q),
    .fetch_pending_slot(u_reorder.fetch_slot_s1_q),
    .fetch_data(u_reorder.read_data),
    .prefetch_count(u_reorder.prefetch_count),
    .prefetch_read(u_reorder.u_prefetch.read_pointer_q),
    .prefetch_write(u_reorder.u_prefetch.write_pointer_q),
    .prefetch_item(u_reorder.u_prefetch.storage_q),
    .head_valid(u_reorder.head_valid),
    .head_pair(u_reorder.pair_q),
    .op_valid(u_reorder.op_valid_q),
    .op_free({u_reorder.op_q[1].free, u_reorder.op_q[0].free}),
    .op_entry({u_reorder.op_q[1].entry, u_reorder.op_q[0].entry}),
    .op_count({u_reorder.op_q[1].count, u_reorder.op_q[0].count}),
    .op_more({u_reorder.op_q[1].more, u_reorder.op_q[0].more}),
    .op_close({u_reorder.op_q[1].close, u_reorder.op_q[0].close}),
    .op_tag({u_reorder.op_q[1].tag, u_reorder.op_q[0].tag}),
    .report_closed(u_reorder.report_closed_q),
    .retire_report(u_reorder.retire_report_q),
    .egress_report(u_reorder.egress_report_q),
    .report_count(u_reorder.report_count_q),
    .report_overflow(u_reorder.report_overflow_q),
    .report_tag(u_reorder.report_tag_q),
    .egress_head_valid(u_egress.head_valid_q),
    .egress_ended(u_egress.ended_q),
    .report_active(u_egress.report_active_q),
    .head_user(u_egress.user_q),
    .report_user(u_egress.report_user_q),
    .pipe_valid(u_egress.pipe_valid_q),
    .pipe_last({
      u_egress.pipe_q[2].beat.last, u_egress.pipe_q[1].beat.last, u_egress.pipe_q[0].beat.last
    }),
    .pipe_user({
      u_egress.pipe_q[2].beat.user, u_egress.pipe_q[1].beat.user, u_egress.pipe_q[0].beat.user
    }),
    .out_count(u_egress.u_out.count_q),
    .out_read(u_egress.u_out.read_pointer_q),
    .out_write(u_egress.u_out.write_pointer_q),
    .out_item(u_egress.u_out.storage_q),
    .out_credit(u_egress.credit_q),
    .slot_memory('{default: '0})
);
`endif
