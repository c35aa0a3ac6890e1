// ============================================================================
// dmsn_top_checker.sv : cover points that span several units
// ============================================================================

module dmsn_top_checker
  import dmsn_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                reset_n,
    input logic                                init_done,
    input logic                                ingress_window_valid,
    input logic                                ingress_window_first,
    input tag_t                                ingress_window_tag,
    input police_mode_e                        ingress_window_police_mode,
    input logic                                window_hash_valid,
    input logic                                hash_bloom_valid,
    input logic                                bloom_collector_valid,
    input logic                                m_axis_tvalid,
    input logic                                engine_fetch_pop,
    input logic           [               7:0] descriptor_opcode,
    input counter_steps_t                      command_counts,
    input engine_status_t                      command_regs_status,
    input filter_map_t                         ingress_command_map_active,
    input logic           [CHANNELS*FILLS-1:0] fill_valid_q,
    input logic           [CHANNELS*FILLS-1:0] fill_stale_q,
    input logic                                rebuilding,
    input logic                                key_flush,
    input logic                                s_axis_tvalid,
    input logic                                s_axis_tready,
    input logic                                s_axis_tlast,
    input logic                                release_valid,
    input logic                                release_ready,
    input logic                                release_last,
    input logic                                hold_valid,
    input logic                                start_valid,
    input logic           [     BEAT_BITS-1:0] m_axis_tdata,
    input logic                                m_axis_tready,
    input logic                                m_axis_tlast,
    input logic           [TUSER_OUT_BITS-1:0] m_axis_tuser,
    input logic                                set_done,
    input logic                                set_failed,
    input parity_event_t                       bloom_regs_parity_event,
    input parity_event_t                       cache_regs_parity_event,
    input logic                                scrub_enable,
    input counter_steps_t                      ingress_counts,
    input counter_steps_t                      bloom_counts,
    input counter_steps_t                      collector_counts,
    input counter_steps_t                      tracker_counts,
    input counter_steps_t                      cache_counts,
    input counter_steps_t                      release_counts,
    input counter_steps_t                      axi_counts
);

  // ==========================================================================
  // Descriptor in execution
  // ==========================================================================

  logic executing_q;
  logic in_packet;
  logic front_busy;
  logic fill_turned_stale;
  logic [CHANNELS*FILLS-1:0] stale_before_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      executing_q <= 1'b0;
    end else if (engine_fetch_pop) begin
      executing_q <= 1'b1;
    end else if ((command_counts[COUNT_DESCRIPTORS_DONE] != '0)
                 || (command_counts[COUNT_DESCRIPTORS_FAILED] != '0)) begin
      executing_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    stale_before_q <= fill_stale_q;
  end

  // Packet in progress at the ingress input, from the port and release
  // handshakes. The ingress checker holds it against the ingress flag.
  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      in_packet <= 1'b0;
    end else if (s_axis_tvalid && s_axis_tready) begin
      in_packet <= !s_axis_tlast;
    end else if (release_valid && release_ready) begin
      in_packet <= !release_last;
    end
  end

  assign front_busy = in_packet || ingress_window_valid || window_hash_valid || hash_bloom_valid
                    || bloom_collector_valid;
  assign fill_turned_stale = (fill_valid_q & fill_stale_q & ~stale_before_q) != '0;

  // ==========================================================================
  // Updates under traffic
  // ==========================================================================

  rebuild_under_traffic :
  cover property (@(posedge clk) disable iff (!reset_n)
    executing_q && (descriptor_opcode == 8'(OP_REBUILD)) && front_busy);

  insert_under_traffic :
  cover property (@(posedge clk) disable iff (!reset_n)
    executing_q && (descriptor_opcode == 8'(OP_INSERT)) && front_busy);

  swap_under_traffic :
  cover property (@(posedge clk) disable iff (!reset_n)
    executing_q && (descriptor_opcode == 8'(OP_SWAP)) && front_busy);

  // A packet in progress holds the old map while the engine waits for the new
  swap_waits_for_packet :
  cover property (@(posedge clk) disable iff (!reset_n)
    executing_q && (descriptor_opcode == 8'(OP_SWAP)) && in_packet
    && (ingress_command_map_active != command_regs_status.map));

  key_write_under_traffic :
  cover property (@(posedge clk) disable iff (!reset_n) key_flush && front_busy);

  delete_during_fill :
  cover property (@(posedge clk) disable iff (!reset_n)
    executing_q && (descriptor_opcode == 8'(OP_DELETE)) && fill_turned_stale);

  // ==========================================================================
  // Counter steps
  // ==========================================================================

  // The units' steps are ORed into the counters, which is exact only while
  // every counter steps from one unit in a cycle
  localparam int COUNT_SOURCES = 8;

  counter_steps_t [COUNT_SOURCES-1:0] unit_counts;
  logic [int'(COUNTERS)-1:0] counts_shared;

  assign unit_counts = {
    ingress_counts,
    bloom_counts,
    collector_counts,
    tracker_counts,
    cache_counts,
    release_counts,
    command_counts,
    axi_counts
  };

  always_comb begin
    for (int n = 0; n < COUNTERS; n++) begin
      logic [COUNT_SOURCES-1:0] stepping;
      for (int u = 0; u < COUNT_SOURCES; u++) begin
        stepping[u] = unit_counts[u][n] != '0;
      end
      counts_shared[n] = !$onehot0(stepping);
    end
  end

  counts_from_one_unit :
  assert property (@(posedge clk) disable iff (!reset_n) counts_shared == '0);

  // ==========================================================================
  // Parity
  // ==========================================================================

  set_refused_under_traffic :
  cover property (@(posedge clk) disable iff (!reset_n) set_done && set_failed && front_busy);

  parity_events_in_one_cycle :
  cover property (@(posedge clk) disable iff (!reset_n)
    bloom_regs_parity_event.valid && cache_regs_parity_event.valid);

  filter_event_under_traffic :
  cover property (@(posedge clk) disable iff (!reset_n)
    bloom_regs_parity_event.valid && front_busy);

  cache_event_during_fill :
  cover property (@(posedge clk) disable iff (!reset_n)
    cache_regs_parity_event.valid && (fill_valid_q != '0));

  scrub_off_under_traffic :
  cover property (@(posedge clk) disable iff (!reset_n) init_done && !scrub_enable && front_busy);

  // ==========================================================================
  // Reset
  // ==========================================================================

  reset_under_traffic :
  cover property (@(posedge clk) reset_n && init_done && (in_packet || m_axis_tvalid) ##1 !rst_n);

  reset_during_rebuild :
  cover property (@(posedge clk) reset_n && init_done && rebuilding && in_packet ##1 !rst_n);

  // ==========================================================================
  // Held reports
  // ==========================================================================

  // Every packet is followed from its first beat at acceptance to its report
  // by one source bit (1 for a released segment). Ingress keeps packet order,
  // so a first beat is decided at stage 3 (held, no report) or starts its
  // report at stage 4, oldest first, and reports leave in the same order.
  localparam int UNDECIDED_DEPTH = 8;
  localparam int UNDECIDED_BITS = $clog2(UNDECIDED_DEPTH + 1);
  localparam int UNDECIDED_INDEX_BITS = $clog2(UNDECIDED_DEPTH);
  localparam int HEADER_HELD = 12;
  localparam logic [UNDECIDED_BITS-1:0] UNDECIDED_FULL = UNDECIDED_BITS'(UNDECIDED_DEPTH);

  logic [UNDECIDED_DEPTH-1:0] undecided_q;
  logic [ UNDECIDED_BITS-1:0] undecided_count_q;
  logic [           TAGS-1:0] reported_q;
  logic [       TAG_BITS-1:0] report_read_q;
  logic [       TAG_BITS-1:0] report_write_q;
  logic [         TAG_BITS:0] report_count_q;
  logic                       port_in_packet_q;
  logic                       released_in_packet_q;
  logic                       in_report_q;
  logic                       port_first;
  logic                       released_first;
  logic [ UNDECIDED_BITS-1:0] decided;
  logic [ UNDECIDED_BITS-1:0] kept;
  logic                       started_source;
  logic                       held_source;
  logic                       report_sent;
  logic                       header_beat;
  logic                       report_done;

  assign port_first = s_axis_tvalid && s_axis_tready && !port_in_packet_q;
  assign released_first = release_valid && release_ready && !released_in_packet_q;
  assign decided = UNDECIDED_BITS'(start_valid) + UNDECIDED_BITS'(hold_valid);
  assign kept = undecided_count_q - decided;
  assign started_source = undecided_q[0];
  assign held_source = start_valid ? undecided_q[1] : undecided_q[0];
  assign report_sent = m_axis_tvalid && m_axis_tready && m_axis_tuser[TUSER_OUT_BITS-1];
  assign header_beat = report_sent && !in_report_q;
  assign report_done = report_sent && m_axis_tlast;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      port_in_packet_q     <= 1'b0;
      released_in_packet_q <= 1'b0;
      in_report_q          <= 1'b0;
      undecided_q          <= '0;
      undecided_count_q    <= '0;
      reported_q           <= '0;
      report_read_q        <= '0;
      report_write_q       <= '0;
      report_count_q       <= '0;
    end else begin
      if (s_axis_tvalid && s_axis_tready) begin
        port_in_packet_q <= !s_axis_tlast;
      end
      if (release_valid && release_ready) begin
        released_in_packet_q <= !release_last;
      end
      if (report_sent) begin
        in_report_q <= !m_axis_tlast;
      end

      undecided_q <= undecided_q >> decided;
      if (port_first || released_first) begin
        undecided_q[UNDECIDED_INDEX_BITS'(kept)] <= released_first;
      end
      undecided_count_q <= kept + UNDECIDED_BITS'(port_first || released_first);

      if (start_valid) begin
        reported_q[report_write_q] <= started_source;
        report_write_q <= report_write_q + 1'b1;
      end
      if (report_done) begin
        report_read_q <= report_read_q + 1'b1;
      end
      if (start_valid != report_done) begin
        report_count_q <= start_valid ? report_count_q + 1'b1 : report_count_q - 1'b1;
      end
    end
  end

  undecided_in_order :
  assert property (@(posedge clk) disable iff (!reset_n)
    (undecided_count_q >= decided) && (kept < UNDECIDED_FULL));

  released_never_held :
  assert property (@(posedge clk) disable iff (!reset_n) hold_valid |-> !held_source);

  report_has_packet :
  assert property (@(posedge clk) disable iff (!reset_n) header_beat |-> report_count_q != '0);

  held_report_was_released :
  assert property (@(posedge clk) disable iff (!reset_n)
    header_beat && m_axis_tdata[HEADER_HELD] |-> reported_q[report_read_q]);

  released_report_is_held :
  assert property (@(posedge clk) disable iff (!reset_n)
    header_beat && reported_q[report_read_q] |-> m_axis_tdata[HEADER_HELD]);

  cover_top_held_report :
  cover property (@(posedge clk) disable iff (!reset_n) header_beat && m_axis_tdata[HEADER_HELD]);

  // ==========================================================================
  // Policed reports
  // ==========================================================================

  // Scanned packets take tags in order and report in the same order, so a
  // count of headers gives the tag of each report
  localparam int HEADER_POLICED = 13;

  logic [TAGS-1:0] charged_q;
  tag_t            header_tag_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      charged_q    <= '0;
      header_tag_q <= '0;
    end else begin
      if (ingress_window_valid && ingress_window_first) begin
        charged_q[ingress_window_tag] <= ingress_window_police_mode == POLICE_CHARGED;
      end
      if (header_beat) begin
        header_tag_q <= header_tag_q + 1'b1;
      end
    end
  end

  // An open or dropped packet never loses a hit to a charge
  policed_report_was_charged :
  assert property (@(posedge clk) disable iff (!reset_n)
    header_beat && m_axis_tdata[HEADER_POLICED] |-> charged_q[header_tag_q]);

  cover_top_policed_report :
  cover property (@(posedge clk) disable iff (!reset_n)
    header_beat && m_axis_tdata[HEADER_POLICED]);

  // A released segment taken while port input waits at a packet boundary
  cover_top_release_ahead_of_input :
  cover property (@(posedge clk) disable iff (!reset_n)
    released_first && s_axis_tvalid && !port_in_packet_q);

endmodule

bind dmsn_top dmsn_top_checker u_top_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .reset_n                   (reset_n),
    .init_done                 (init_done),
    .ingress_window_valid      (ingress_window_valid),
    .ingress_window_first      (ingress_window_beat.meta.first),
    .ingress_window_tag        (ingress_window_beat.meta.tag),
    .ingress_window_police_mode(ingress_window_beat.meta.police.mode),
    .window_hash_valid         (window_hash_valid),
    .hash_bloom_valid          (hash_bloom_valid),
    .bloom_collector_valid     (bloom_collector_valid),
    .m_axis_tvalid             (m_axis_tvalid),
    .engine_fetch_pop          (command_top_descriptor_taken),
    .descriptor_opcode         (command_top_opcode),
    .command_counts            (command_counts),
    .command_regs_status       (command_regs_status),
    .ingress_command_map_active(ingress_command_map_active),
    .fill_valid_q              (cache_top_fills_valid),
    .fill_stale_q              (cache_top_fills_stale),
    .rebuilding                (command_top_rebuilding),
    .key_flush                 (regs_command_key_flush),
    .s_axis_tvalid             (s_axis_tvalid),
    .s_axis_tready             (s_axis_tready),
    .s_axis_tlast              (s_axis_tlast),
    .release_valid             (reassembly_ingress_release_valid),
    .release_ready             (ingress_reassembly_release_ready),
    .release_last              (reassembly_ingress_release_beat.last),
    .hold_valid                (ingress_reassembly_hold_valid),
    .start_valid               (ingress_history_start_valid),
    .m_axis_tdata              (m_axis_tdata),
    .m_axis_tready             (m_axis_tready),
    .m_axis_tlast              (m_axis_tlast),
    .m_axis_tuser              (m_axis_tuser),
    .set_done                  (bloom_command_set_done),
    .set_failed                (bloom_command_set_failed),
    .bloom_regs_parity_event   (bloom_regs_parity_event),
    .cache_regs_parity_event   (cache_regs_parity_event),
    .scrub_enable              (regs_config.scrub_enable),
    .ingress_counts            (ingress_counts),
    .bloom_counts              (bloom_counts),
    .collector_counts          (collector_counts),
    .tracker_counts            (tracker_counts),
    .cache_counts              (cache_counts),
    .release_counts            (release_counts),
    .axi_counts                (axi_counts)
);
