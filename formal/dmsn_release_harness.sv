// ============================================================================
// dmsn_release_harness.sv : release under its neighbours' contracts
// ============================================================================

module dmsn_release_harness
  import dmsn_pkg::*;
#(
    parameter int RETIRE_BOUND = 16,
    parameter int REPORT_BOUND = 24
) (
    input logic           clk,
    input logic           issue,
    input logic           issue_mark,
    input logic           issue_last,
    input logic           write_valid,
    input reorder_write_t write,
    input logic           start,
    input logic           beat_written,
    input packet_entry_t  info,
    input logic           ready
);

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

  logic                                    tracker_release_valid;
  reorder_write_t                          tracker_release_write;
  logic                                    release_tracker_drain_valid;
  entry_t                                  release_tracker_drain_entry;
  logic           [                   2:0] release_tracker_drain_pair;
  logic                                    release_tracker_free_valid;
  entry_t                                  release_tracker_free_entry;
  logic                                    release_collector_free;
  logic                                    ingress_release_start;
  logic                                    ingress_release_beat_written;
  tag_t                                    release_history_info_tag;
  packet_entry_t                           history_release_info;
  logic                                    release_history_read_valid;
  line_t                                   release_history_read_line;
  logic           [   BEAT_INDEX_BITS-1:0] release_history_read_beat;
  logic                                    release_ingress_tag_free;
  logic                                    release_ingress_lines_free_valid;
  logic           [           LINE_BITS:0] release_ingress_lines_free_count;
  logic                                    release_ingress_settle_valid;
  tag_t                                    release_ingress_settle_tag;
  logic           [REPORT_CHARGE_BITS-1:0] release_ingress_settle_beats;
  gen_t                                    release_regs_oldest_gen;
  counter_steps_t                          release_counts;
  logic           [         BEAT_BITS-1:0] m_axis_tdata;
  logic           [        BEAT_BYTES-1:0] m_axis_tkeep;
  logic                                    m_axis_tlast;
  logic           [    TUSER_OUT_BITS-1:0] m_axis_tuser;
  logic                                    m_axis_tvalid;
  logic                                    m_axis_tready;

  dmsn_release u_release (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .m_axis_tdata                    (m_axis_tdata),
      .m_axis_tkeep                    (m_axis_tkeep),
      .m_axis_tlast                    (m_axis_tlast),
      .m_axis_tuser                    (m_axis_tuser),
      .m_axis_tvalid                   (m_axis_tvalid),
      .m_axis_tready                   (m_axis_tready),
      .tracker_release_valid           (tracker_release_valid),
      .tracker_release_write           (tracker_release_write),
      .release_tracker_drain_valid     (release_tracker_drain_valid),
      .release_tracker_drain_entry     (release_tracker_drain_entry),
      .release_tracker_drain_pair      (release_tracker_drain_pair),
      .tracker_release_drain_sig       ('0),
      .release_tracker_free_valid      (release_tracker_free_valid),
      .release_tracker_free_entry      (release_tracker_free_entry),
      .release_collector_free          (release_collector_free),
      .ingress_release_start           (ingress_release_start),
      .ingress_release_beat_written    (ingress_release_beat_written),
      .release_history_info_tag        (release_history_info_tag),
      .history_release_info            (history_release_info),
      .release_history_read_valid      (release_history_read_valid),
      .release_history_read_line       (release_history_read_line),
      .release_history_read_beat       (release_history_read_beat),
      .history_release_read_data       ('0),
      .release_ingress_tag_free        (release_ingress_tag_free),
      .release_ingress_lines_free_valid(release_ingress_lines_free_valid),
      .release_ingress_lines_free_count(release_ingress_lines_free_count),
      .release_ingress_settle_valid    (release_ingress_settle_valid),
      .release_ingress_settle_tag      (release_ingress_settle_tag),
      .release_ingress_settle_beats    (release_ingress_settle_beats),
      .command_release_current_gen     ('0),
      .release_regs_oldest_gen         (release_regs_oldest_gen),
      .release_counts                  (release_counts)
  );

  dmsn_release_formal #(
      .RETIRE_BOUND  (RETIRE_BOUND),
      .REPORT_BOUND  (REPORT_BOUND),
      .CHECK_SLOT_RAM(1)
  ) u_formal (
      .clk(clk),
      .rst_n(rst_n),
      .tracker_release_valid(tracker_release_valid),
      .tracker_release_write(tracker_release_write),
      .release_tracker_drain_valid(release_tracker_drain_valid),
      .release_tracker_drain_entry(release_tracker_drain_entry),
      .release_tracker_drain_pair(release_tracker_drain_pair),
      .release_tracker_free_valid(release_tracker_free_valid),
      .release_tracker_free_entry(release_tracker_free_entry),
      .reorder_egress_report_valid(u_release.reorder_egress_report_valid),
      .reorder_egress_report_count(u_release.reorder_egress_report_count),
      .reorder_egress_report_overflow(u_release.reorder_egress_report_overflow),
      .reorder_egress_report_tag(u_release.reorder_egress_report_tag),
      .egress_reorder_report_done(u_release.egress_reorder_report_done),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .head_pop(u_release.u_reorder.head_pop),
      .head_slot(u_release.u_reorder.head.slot),
      .update_valid(u_release.u_reorder.update_valid),
      .update_report(u_release.u_reorder.update_report_q),
      .report_ready(u_release.u_reorder.report_ready_q),
      .capture(u_release.u_egress.capture),
      .capture_tag(u_release.u_egress.info_tag_q),
      .capture_user(history_release_info.info.user),
      .report_setup(u_release.u_egress.report_setup),
      .head_tag(u_release.u_egress.head_tag_q),
      .slot_valid(u_release.u_reorder.slot_valid_q),
      .fetch_slot(u_release.u_reorder.fetch_slot_q),
      .fetch_pending(u_release.u_reorder.fetch_s1_q),
      .fetch_pending_slot(u_release.u_reorder.fetch_slot_s1_q),
      .fetch_data(u_release.u_reorder.read_data),
      .prefetch_count(u_release.u_reorder.prefetch_count),
      .prefetch_read(u_release.u_reorder.u_prefetch.read_pointer_q),
      .prefetch_write(u_release.u_reorder.u_prefetch.write_pointer_q),
      .prefetch_item(u_release.u_reorder.u_prefetch.storage_q),
      .head_valid(u_release.u_reorder.head_valid),
      .head_pair(u_release.u_reorder.pair_q),
      .op_valid(u_release.u_reorder.op_valid_q),
      .op_free({u_release.u_reorder.op_q[1].free, u_release.u_reorder.op_q[0].free}),
      .op_entry({u_release.u_reorder.op_q[1].entry, u_release.u_reorder.op_q[0].entry}),
      .op_count({u_release.u_reorder.op_q[1].count, u_release.u_reorder.op_q[0].count}),
      .op_more({u_release.u_reorder.op_q[1].more, u_release.u_reorder.op_q[0].more}),
      .op_close({u_release.u_reorder.op_q[1].close, u_release.u_reorder.op_q[0].close}),
      .op_tag({u_release.u_reorder.op_q[1].tag, u_release.u_reorder.op_q[0].tag}),
      .report_closed(u_release.u_reorder.report_closed_q),
      .retire_report(u_release.u_reorder.retire_report_q),
      .egress_report(u_release.u_reorder.egress_report_q),
      .report_count(u_release.u_reorder.report_count_q),
      .report_overflow(u_release.u_reorder.report_overflow_q),
      .report_tag(u_release.u_reorder.report_tag_q),
      .egress_head_valid(u_release.u_egress.head_valid_q),
      .egress_ended(u_release.u_egress.ended_q),
      .report_active(u_release.u_egress.report_active_q),
      .head_user(u_release.u_egress.user_q),
      .report_user(u_release.u_egress.report_user_q),
      .pipe_valid(u_release.u_egress.pipe_valid_q),
      .pipe_last({
        u_release.u_egress.pipe_q[2].beat.last,
        u_release.u_egress.pipe_q[1].beat.last,
        u_release.u_egress.pipe_q[0].beat.last
      }),
      .pipe_user({
        u_release.u_egress.pipe_q[2].beat.user,
        u_release.u_egress.pipe_q[1].beat.user,
        u_release.u_egress.pipe_q[0].beat.user
      }),
      .out_count(u_release.u_egress.u_out.count_q),
      .out_read(u_release.u_egress.u_out.read_pointer_q),
      .out_write(u_release.u_egress.u_out.write_pointer_q),
      .out_item(u_release.u_egress.u_out.storage_q),
      .out_credit(u_release.u_egress.credit_q),
      .slot_memory(u_release.u_reorder.u_slot_ram.g_flops.memory)
  );

  // ==========================================================================
  // Collector and tracker: slots issued in order, each written once
  // ==========================================================================

  // A slot is issued when the collector sends its item, and the packet tag
  // steps after every item with last set.
  slot_index_t                       issue_slot_q;
  logic        [REORDER_ENTRIES-1:0] issued_q;
  logic        [REORDER_ENTRIES-1:0] slot_mark_q;
  logic        [REORDER_ENTRIES-1:0] slot_last_q;
  tag_t        [REORDER_ENTRIES-1:0] slot_tag_q;
  tag_t                              packet_tag_q;
  logic        [TRACKER_ENTRIES-1:0] held_q;
  logic                              issue_go;

  assign issue_go = issue && !issued_q[issue_slot_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_slot_q <= '0;
      issued_q     <= '0;
      packet_tag_q <= '0;
      held_q       <= '0;
    end else begin
      if (tracker_release_valid) begin
        issued_q[tracker_release_write.slot] <= 1'b0;
      end
      if (issue_go) begin
        issued_q[issue_slot_q] <= 1'b1;
        issue_slot_q           <= issue_slot_q + 1'b1;
        if (issue_last) begin
          packet_tag_q <= packet_tag_q + 1'b1;
        end
      end
      if (release_tracker_free_valid) begin
        held_q[release_tracker_free_entry] <= 1'b0;
      end
      if (tracker_release_valid && !tracker_release_write.mark
          && (tracker_release_write.match_count > match_count_t'(2))) begin
        held_q[tracker_release_write.entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_go) begin
      slot_mark_q[issue_slot_q] <= issue_mark;
      slot_last_q[issue_slot_q] <= issue_last;
      slot_tag_q[issue_slot_q]  <= packet_tag_q;
    end
  end

  // Slots come back to the collector only through release, so a slot is
  // not issued again before its credit returns.
  logic [$clog2(REORDER_ENTRIES+1)-1:0] credits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= ($clog2(REORDER_ENTRIES + 1))'(REORDER_ENTRIES);
    end else begin
      credits_q <= credits_q - (issue_go ? 1'b1 : 1'b0) + (release_collector_free ? 1'b1 : 1'b0);
    end
  end

  always_comb begin
    tracker_release_write = write;
    tracker_release_write.sig = '0;
    tracker_release_write.end_pos = '0;
    tracker_release_valid = write_valid;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (issue) begin
        assume (credits_q != '0);
        assume (!issue_mark || issue_last);
      end
      if (write_valid) begin
        assume (issued_q[write.slot]);
        assume (write.mark == slot_mark_q[write.slot]);
        assume (write.last == slot_last_q[write.slot]);
        assume (write.tag == slot_tag_q[write.slot]);
        assume (write.match_count <= match_count_t'(REPORT_CAP + 1));
        if (!write.mark && (write.match_count > match_count_t'(2))) begin
          assume (!held_q[write.entry]);
        end
      end
    end
  end

  // ==========================================================================
  // Invariants of the harness
  // ==========================================================================

  // The slots from the retire pointer up to the issue pointer are issued or
  // written, never both, and their number is the credits taken. Each held
  // entry belongs to one written slot or is owed its free.
  localparam int OCCUPIED_BITS = REORDER_BITS + 1;

  logic [  OCCUPIED_BITS-1:0] occupied;
  logic [REORDER_ENTRIES-1:0] occupancy_ok;
  logic [TRACKER_ENTRIES-1:0] held_ok;
  logic                       credits_ok;

  assign occupied = OCCUPIED_BITS'(REORDER_ENTRIES) - OCCUPIED_BITS'(credits_q)
                  - OCCUPIED_BITS'(release_collector_free);
  assign credits_ok = ({1'b0, credits_q} + (OCCUPIED_BITS + 1)'(release_collector_free)
                       <= (OCCUPIED_BITS + 1)'(REORDER_ENTRIES))
                   && (issue_slot_q == u_formal.retire_q + slot_index_t'(occupied));

  for (genvar slot = 0; slot < REORDER_ENTRIES; slot++) begin : g_occupancy
    slot_index_t distance;
    assign distance = slot_index_t'(slot) - u_formal.retire_q;
    assign occupancy_ok[slot] = !(issued_q[slot] && u_formal.written_q[slot])
        && ((issued_q[slot] || u_formal.written_q[slot])
            == (OCCUPIED_BITS'(distance) < occupied));
  end

  for (genvar e = 0; e < TRACKER_ENTRIES; e++) begin : g_held
    localparam entry_t ENTRY = entry_t'(e);
    logic [OCCUPIED_BITS-1:0] claims;
    always_comb begin
      claims = OCCUPIED_BITS'(u_formal.owed_q[e]);
      for (int slot = 0; slot < REORDER_ENTRIES; slot++) begin
        if (u_formal.written_q[slot] && (u_formal.slot_count_q[slot] > match_count_t'(2))
            && (u_formal.slot_entry_q[slot] == ENTRY)) begin
          claims = claims + 1'b1;
        end
      end
    end
    assign held_ok[e] = (claims == OCCUPIED_BITS'(held_q[e]));
  end

  // Packet tags step at every slot with last set, counted from the packets
  // whose last slot has retired. A written slot holds the fields it was
  // issued with.
  logic        [REORDER_ENTRIES-1:0] chain_ok;
  tag_t                              closed;
  slot_index_t                       newest;
  logic                              next_ok;

  assign closed = u_formal.handed_q + tag_t'(u_formal.expect_count_q);
  assign newest = u_formal.retire_q + slot_index_t'(occupied) - 1'b1;
  assign next_ok = (occupied == '0) ? (packet_tag_q == closed)
                 : (packet_tag_q == slot_tag_q[newest] + tag_t'(slot_last_q[newest]));

  for (genvar slot = 0; slot < REORDER_ENTRIES; slot++) begin : g_chain
    localparam slot_index_t SLOT = slot_index_t'(slot);
    slot_index_t distance;

    assign distance = SLOT - u_formal.retire_q;

    assign chain_ok[slot] = !(OCCUPIED_BITS'(distance) < occupied)
        || (((distance != '0) || (slot_tag_q[slot] == closed))
            && (!(OCCUPIED_BITS'(distance) + 1'b1 < occupied)
                || (slot_tag_q[SLOT+1'b1] == slot_tag_q[slot] + tag_t'(slot_last_q[slot])))
            && (!u_formal.written_q[slot]
                || ((u_formal.slot_tag_q[slot] == slot_tag_q[slot])
                    && (u_formal.slot_last_q[slot] == slot_last_q[slot]))));
  end

  always_comb begin
    if (rst_n) begin
      release_invariant_chain : assert ((&chain_ok) && next_ok);
      release_invariant_occupancy : assert ((&occupancy_ok) && credits_ok);
      release_invariant_held : assert (&held_ok);
    end
  end

  // ==========================================================================
  // Ingress and history
  // ==========================================================================

  // Packets start in tag order, at most TAGS live, each before its last
  // item is issued.
  logic [TAG_BITS:0] live_q;
  logic [TAG_BITS:0] open_q;
  logic              start_go;
  logic              close_go;

  assign start_go = start;
  assign close_go = issue_go && issue_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      open_q <= '0;
    end else begin
      live_q <= live_q + (start_go ? 1'b1 : 1'b0) - (release_ingress_tag_free ? 1'b1 : 1'b0);
      open_q <= open_q + (start_go ? 1'b1 : 1'b0) - (close_go ? 1'b1 : 1'b0);
    end
  end

  assign ingress_release_start        = start_go;
  assign ingress_release_beat_written = beat_written;
  assign m_axis_tready                = ready;

  always @(posedge clk) begin
    if (rst_n) begin
      if (start) begin
        assume (live_q < (TAG_BITS + 1)'(TAGS));
      end
      if (issue && issue_last) begin
        assume (open_q != '0);
      end
    end
  end

  // Every live packet is still in the start delay, waiting for capture,
  // captured and unsent, or freed in the last cycle
  logic [TAG_BITS:0] live_parts;

  assign live_parts = (TAG_BITS + 1)'(u_release.u_egress.start_delay_q[0])
                    + (TAG_BITS + 1)'(u_release.u_egress.start_delay_q[1])
                    + (TAG_BITS + 1)'(u_release.u_egress.start_delay_q[2])
                    + u_release.u_egress.pending_q + u_formal.unsent_q
                    + (TAG_BITS + 1)'(release_ingress_tag_free);

  always_comb begin
    if (rst_n) begin
      release_invariant_live : assert (live_q == live_parts);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cover_report_handed : cover (u_release.egress_reorder_report_done);
      cover_drain : cover (release_tracker_drain_valid);
      cover_free : cover (release_tracker_free_valid);
      cover_report_sent : cover (m_axis_tvalid && m_axis_tready && m_axis_tlast);
      cover_payload_sent :
      cover (m_axis_tvalid && m_axis_tready && !m_axis_tuser[TUSER_OUT_BITS-1]);
      cover_write_at_retire : cover (tracker_release_valid && release_collector_free);
    end
  end

`ifdef DMSN_FORMAL_PROGRESS

  // ==========================================================================
  // Progress environment: empty packets, output always ready
  // ==========================================================================

  always_comb begin
    history_release_info = info;
    history_release_info.ended = 1'b1;
    history_release_info.closing.length = '0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (ready);
      assume (!beat_written);
    end
  end
`else
  assign history_release_info = info;
`endif

endmodule
