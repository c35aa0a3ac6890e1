// ============================================================================
// dmsn_top.sv : Damson-DPI signature scanner top level
// ============================================================================

module dmsn_top
  import dmsn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Payload in
    input  logic [    BEAT_BITS-1:0] s_axis_tdata,
    input  logic [   BEAT_BYTES-1:0] s_axis_tkeep,
    input  logic                     s_axis_tlast,
    input  logic [TUSER_IN_BITS-1:0] s_axis_tuser,
    input  logic                     s_axis_tvalid,
    output logic                     s_axis_tready,

    // Payload and reports out
    output logic [     BEAT_BITS-1:0] m_axis_tdata,
    output logic [    BEAT_BYTES-1:0] m_axis_tkeep,
    output logic                      m_axis_tlast,
    output logic [TUSER_OUT_BITS-1:0] m_axis_tuser,
    output logic                      m_axis_tvalid,
    input  logic                      m_axis_tready,

    // Signature table and command ring reads
    output logic [  AXI_ID_BITS-1:0] m_axi_arid,
    output logic [AXI_ADDR_BITS-1:0] m_axi_araddr,
    output logic [              7:0] m_axi_arlen,
    output logic [              2:0] m_axi_arsize,
    output logic [              1:0] m_axi_arburst,
    output logic [              3:0] m_axi_arcache,
    output logic [              2:0] m_axi_arprot,
    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,
    input  logic [  AXI_ID_BITS-1:0] m_axi_rid,
    input  logic [AXI_DATA_BITS-1:0] m_axi_rdata,
    input  logic [              1:0] m_axi_rresp,
    input  logic                     m_axi_rlast,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready,

    // Second DRAM channel, signature table reads only
    output logic [ AXI1_ID_BITS-1:0] m_axi1_arid,
    output logic [AXI_ADDR_BITS-1:0] m_axi1_araddr,
    output logic [              7:0] m_axi1_arlen,
    output logic [              2:0] m_axi1_arsize,
    output logic [              1:0] m_axi1_arburst,
    output logic [              3:0] m_axi1_arcache,
    output logic [              2:0] m_axi1_arprot,
    output logic                     m_axi1_arvalid,
    input  logic                     m_axi1_arready,
    input  logic [ AXI1_ID_BITS-1:0] m_axi1_rid,
    input  logic [AXI_DATA_BITS-1:0] m_axi1_rdata,
    input  logic [              1:0] m_axi1_rresp,
    input  logic                     m_axi1_rlast,
    input  logic                     m_axi1_rvalid,
    output logic                     m_axi1_rready,

    // Registers
    input  logic [AXIL_ADDR_BITS-1:0] s_axil_awaddr,
    input  logic [               2:0] s_axil_awprot,
    input  logic                      s_axil_awvalid,
    output logic                      s_axil_awready,
    input  logic [AXIL_DATA_BITS-1:0] s_axil_wdata,
    input  logic [               3:0] s_axil_wstrb,
    input  logic                      s_axil_wvalid,
    output logic                      s_axil_wready,
    output logic [               1:0] s_axil_bresp,
    output logic                      s_axil_bvalid,
    input  logic                      s_axil_bready,
    input  logic [AXIL_ADDR_BITS-1:0] s_axil_araddr,
    input  logic [               2:0] s_axil_arprot,
    input  logic                      s_axil_arvalid,
    output logic                      s_axil_arready,
    output logic [AXIL_DATA_BITS-1:0] s_axil_rdata,
    output logic [               1:0] s_axil_rresp,
    output logic                      s_axil_rvalid,
    input  logic                      s_axil_rready,

    output logic irq
);

  // ==========================================================================
  // Build checks
  // ==========================================================================

  if (HISTORY_LINES < HISTORY_NEEDED + HISTORY_MARGIN) begin : g_history_check
    $error("history buffer cannot hold the largest packet");
  end
  if (2 * COPIES != BEAT_BYTES) begin : g_copy_check
    $error("filter copies must give one read port per beat byte");
  end
  if (CHANNELS < 1 || CHANNELS > 2) begin : g_channel_check
    $error("one or two DRAM channels are supported");
  end

  // ==========================================================================
  // Reset and initialization
  // ==========================================================================

  logic reset_n;
  logic ingress_init_done;
  logic bloom_init_done;
  logic tracker_init_done;
  logic cache_init_done;
  logic init_done;

  dmsn_reset_sync u_reset_sync (
      .clk        (clk),
      .async_rst_n(rst_n),
      .sync_rst_n (reset_n)
  );

  assign init_done = ingress_init_done & bloom_init_done & tracker_init_done & cache_init_done;

  // ==========================================================================
  // Nets between units
  // ==========================================================================

  // Registers
  config_t regs_config;
  logic regs_command_restart;
  engine_status_t command_regs_status;
  gen_t release_regs_oldest_gen;
  reassembly_status_t reassembly_regs_status;

  // Counters and interrupt causes
  counter_steps_t ingress_counts;
  counter_steps_t bloom_counts;
  counter_steps_t collector_counts;
  counter_steps_t tracker_counts;
  counter_steps_t cache_counts;
  counter_steps_t release_counts;
  counter_steps_t command_counts;
  counter_steps_t axi_counts;
  counter_steps_t all_counts;
  counter_steps_t [CHANNELS-1:0] channel_counts;
  causes_t ingress_causes;
  causes_t bloom_causes;
  causes_t tracker_causes;
  causes_t cache_causes;
  causes_t command_causes;
  causes_t axi_causes;
  causes_t all_causes;
  causes_t [CHANNELS-1:0] channel_causes;

  // Parity errors and retired cache ways
  parity_event_t bloom_regs_parity_event;
  parity_event_t cache_regs_parity_event;
  cache_retired_t cache_regs_retired;

  // Front pipeline
  logic ingress_window_valid;
  ingress_beat_t ingress_window_beat;
  logic window_hash_valid;
  scan_beat_t window_hash_beat;
  probe_mask_t window_hash_window_valid;
  logic hash_bloom_valid;
  scan_beat_t hash_bloom_beat;
  probe_mask_t hash_bloom_window_valid;
  probe_hash_t hash_bloom_hash;
  logic bloom_collector_valid;
  scan_beat_t bloom_collector_beat;
  probe_mask_t bloom_collector_hit;
  logic bloom_collector_fail;
  logic [1:0] collector_ingress_credit;
  logic collector_ingress_lower;
  tag_t collector_ingress_lower_tag;
  logic cache_ingress_fill_pending;

  // Ingress to history and release
  logic ingress_history_tail_valid;
  line_t ingress_history_tail_line;
  line_data_t ingress_history_tail_data;
  logic ingress_history_write_valid;
  history_write_t ingress_history_write;
  logic ingress_history_start_valid;
  tag_t ingress_history_start_tag;
  packet_info_t ingress_history_start_info;
  logic ingress_history_end_valid;
  tag_t ingress_history_end_tag;
  packet_end_t ingress_history_end_info;

  // Ingress and the reassembly buffer
  logic ingress_reassembly_lookup_valid;
  logic [FLOW_BITS-1:0] ingress_reassembly_lookup_flow;
  logic reassembly_ingress_holding_s2;
  logic reassembly_ingress_found;
  hole_t reassembly_ingress_entry;
  hole_view_t reassembly_ingress_hole;
  logic reassembly_ingress_room_new;
  logic reassembly_ingress_room_append;
  logic ingress_reassembly_hold_valid;
  hold_request_t ingress_reassembly_hold;
  logic ingress_reassembly_write_valid;
  held_beat_t ingress_reassembly_write;
  logic ingress_reassembly_release_valid;
  release_request_t ingress_reassembly_release;
  logic ingress_reassembly_quiet;
  logic reassembly_ingress_release_pending;
  logic reassembly_ingress_release_valid;
  release_beat_t reassembly_ingress_release_beat;
  logic ingress_reassembly_release_ready;

  // Release to ingress
  logic release_ingress_tag_free;
  logic release_ingress_lines_free_valid;
  logic [LINE_BITS:0] release_ingress_lines_free_count;
  logic release_ingress_settle_valid;
  tag_t release_ingress_settle_tag;
  logic [REPORT_CHARGE_BITS-1:0] release_ingress_settle_beats;

  // Hash keys and filter families
  key_banks_t regs_key;
  logic regs_command_key_flush;
  bank_flags_t command_regs_key_claim;
  filter_flags_t bloom_family;
  filter_flags_t bloom_holds;
  class_family_t hash_bloom_family;

  // Generation and filter map
  gen_t command_ingress_generation;
  filter_map_t command_ingress_map;
  filter_map_t ingress_command_map_active;

  // Collector to tracker and release
  logic collector_tracker_valid;
  candidate_t collector_tracker_candidate;
  logic tracker_collector_ready;
  logic release_collector_free;
  logic collector_release_policed_valid;
  tag_t collector_release_policed_tag;
  logic collector_release_policed_flag;

  // Tracker and cache
  logic [1:0] tracker_cache_valid;
  lookup_t [1:0] tracker_cache_lookup;
  logic cache_tracker_ready;
  record_lane_t [1:0] cache_compare_lane;
  compare_result_t [1:0] compare_tracker_result;

  // Comparator window reads
  logic compare_history_valid;
  tag_t compare_history_tag;
  pos_t compare_history_end_pos;
  line_data_t history_compare_window;
  packet_info_t history_compare_info;

  // Reorder writes and match drain
  logic tracker_release_valid;
  reorder_write_t tracker_release_write;
  logic release_tracker_drain_valid;
  entry_t release_tracker_drain_entry;
  logic [2:0] release_tracker_drain_pair;
  sig_t [1:0] tracker_release_drain_sig;
  logic release_tracker_free_valid;
  entry_t release_tracker_free_entry;

  // Release reads of the history buffer
  tag_t release_history_info_tag;
  packet_entry_t history_release_info;
  logic release_history_read_valid;
  line_t release_history_read_line;
  logic [BEAT_INDEX_BITS-1:0] release_history_read_beat;
  beat_data_t history_release_read_data;

  // Command engine ports
  logic command_bloom_write_valid;
  filter_write_t command_bloom_write;
  logic bloom_command_write_ready;
  logic bloom_command_set_done;
  logic bloom_command_set_failed;
  logic command_tracker_valid;
  bucket_request_t command_tracker_request;
  logic tracker_command_ready;
  logic tracker_command_read_valid;
  bucket_row_t tracker_command_read_data;
  logic command_cache_invalidate_valid;
  record_t command_cache_invalidate_record;
  logic cache_command_invalidate_ready;
  logic cache_command_invalidate_done;

  // AXI read port clients, one fill port per channel
  logic [CHANNELS-1:0] cache_axi_valid;
  fill_id_t [CHANNELS-1:0] cache_axi_id;
  record_t [CHANNELS-1:0] cache_axi_record;
  logic [CHANNELS-1:0] axi_cache_ready;
  logic [CHANNELS-1:0] axi_cache_valid;
  fill_id_t [CHANNELS-1:0] axi_cache_id;
  logic [CHANNELS-1:0][AXI_DATA_BITS-1:0] axi_cache_data;
  logic [CHANNELS-1:0] axi_cache_last;
  logic [CHANNELS-1:0] axi_cache_error;
  logic command_axi_valid;
  logic [AXI_ADDR_BITS-1:0] command_axi_addr;
  logic [7:0] command_axi_len;
  logic axi_command_ready;
  logic axi_command_valid;
  logic [AXI_DATA_BITS-1:0] axi_command_data;
  logic axi_command_last;
  logic axi_command_error;

  // Observed by the bound checkers
  logic command_top_descriptor_taken;
  logic [7:0] command_top_opcode;
  logic command_top_rebuilding;
  logic [CHANNELS*FILLS-1:0] cache_top_fills_valid;
  logic [CHANNELS*FILLS-1:0] cache_top_fills_stale;

  // ==========================================================================
  // Filter stage
  // ==========================================================================

  dmsn_ingress u_ingress (
      .clk                               (clk),
      .rst_n                             (reset_n),
      .s_axis_tdata                      (s_axis_tdata),
      .s_axis_tkeep                      (s_axis_tkeep),
      .s_axis_tlast                      (s_axis_tlast),
      .s_axis_tuser                      (s_axis_tuser),
      .s_axis_tvalid                     (s_axis_tvalid),
      .s_axis_tready                     (s_axis_tready),
      .init_done                         (init_done),
      .ingress_init_done                 (ingress_init_done),
      .regs_ingress_scan_enable          (regs_config.scan_enable),
      .regs_ingress_first_match          (regs_config.first_match_mode),
      .command_ingress_generation        (command_ingress_generation),
      .command_ingress_map               (command_ingress_map),
      .ingress_command_map_active        (ingress_command_map_active),
      .regs_ingress_reassembly_enable    (regs_config.reassembly_enable),
      .regs_ingress_hold_window          (regs_config.hold_window),
      .regs_ingress_police_enable        (regs_config.police_enable),
      .regs_ingress_police_rate          (regs_config.police_rate),
      .regs_ingress_police_burst         (regs_config.police_burst),
      .ingress_window_valid              (ingress_window_valid),
      .ingress_window_beat               (ingress_window_beat),
      .collector_ingress_credit          (collector_ingress_credit),
      .collector_ingress_lower           (collector_ingress_lower),
      .collector_ingress_lower_tag       (collector_ingress_lower_tag),
      .cache_ingress_fill_pending        (cache_ingress_fill_pending),
      .ingress_history_tail_valid        (ingress_history_tail_valid),
      .ingress_history_tail_line         (ingress_history_tail_line),
      .ingress_history_tail_data         (ingress_history_tail_data),
      .ingress_history_write_valid       (ingress_history_write_valid),
      .ingress_history_write             (ingress_history_write),
      .ingress_history_start_valid       (ingress_history_start_valid),
      .ingress_history_start_tag         (ingress_history_start_tag),
      .ingress_history_start_info        (ingress_history_start_info),
      .ingress_history_end_valid         (ingress_history_end_valid),
      .ingress_history_end_tag           (ingress_history_end_tag),
      .ingress_history_end_info          (ingress_history_end_info),
      .ingress_reassembly_lookup_valid   (ingress_reassembly_lookup_valid),
      .ingress_reassembly_lookup_flow    (ingress_reassembly_lookup_flow),
      .reassembly_ingress_holding_s2     (reassembly_ingress_holding_s2),
      .reassembly_ingress_found          (reassembly_ingress_found),
      .reassembly_ingress_entry          (reassembly_ingress_entry),
      .reassembly_ingress_hole           (reassembly_ingress_hole),
      .reassembly_ingress_room_new       (reassembly_ingress_room_new),
      .reassembly_ingress_room_append    (reassembly_ingress_room_append),
      .ingress_reassembly_hold_valid     (ingress_reassembly_hold_valid),
      .ingress_reassembly_hold           (ingress_reassembly_hold),
      .ingress_reassembly_write_valid    (ingress_reassembly_write_valid),
      .ingress_reassembly_write          (ingress_reassembly_write),
      .ingress_reassembly_release_valid  (ingress_reassembly_release_valid),
      .ingress_reassembly_release        (ingress_reassembly_release),
      .ingress_reassembly_quiet          (ingress_reassembly_quiet),
      .reassembly_ingress_release_pending(reassembly_ingress_release_pending),
      .reassembly_ingress_release_valid  (reassembly_ingress_release_valid),
      .reassembly_ingress_release_beat   (reassembly_ingress_release_beat),
      .ingress_reassembly_release_ready  (ingress_reassembly_release_ready),
      .release_ingress_tag_free          (release_ingress_tag_free),
      .release_ingress_lines_free_valid  (release_ingress_lines_free_valid),
      .release_ingress_lines_free_count  (release_ingress_lines_free_count),
      .release_ingress_settle_valid      (release_ingress_settle_valid),
      .release_ingress_settle_tag        (release_ingress_settle_tag),
      .release_ingress_settle_beats      (release_ingress_settle_beats),
      .ingress_counts                    (ingress_counts),
      .ingress_causes                    (ingress_causes)
  );

  dmsn_reassembly u_reassembly (
      .clk                               (clk),
      .rst_n                             (reset_n),
      .regs_config                       (regs_config),
      .ingress_reassembly_lookup_valid   (ingress_reassembly_lookup_valid),
      .ingress_reassembly_lookup_flow    (ingress_reassembly_lookup_flow),
      .reassembly_ingress_holding_s2     (reassembly_ingress_holding_s2),
      .reassembly_ingress_found          (reassembly_ingress_found),
      .reassembly_ingress_entry          (reassembly_ingress_entry),
      .reassembly_ingress_hole           (reassembly_ingress_hole),
      .reassembly_ingress_room_new       (reassembly_ingress_room_new),
      .reassembly_ingress_room_append    (reassembly_ingress_room_append),
      .ingress_reassembly_hold_valid     (ingress_reassembly_hold_valid),
      .ingress_reassembly_hold           (ingress_reassembly_hold),
      .ingress_reassembly_write_valid    (ingress_reassembly_write_valid),
      .ingress_reassembly_write          (ingress_reassembly_write),
      .ingress_reassembly_release_valid  (ingress_reassembly_release_valid),
      .ingress_reassembly_release        (ingress_reassembly_release),
      .ingress_reassembly_quiet          (ingress_reassembly_quiet),
      .reassembly_ingress_release_pending(reassembly_ingress_release_pending),
      .reassembly_ingress_release_valid  (reassembly_ingress_release_valid),
      .reassembly_ingress_release_beat   (reassembly_ingress_release_beat),
      .ingress_reassembly_release_ready  (ingress_reassembly_release_ready),
      .reassembly_regs_status            (reassembly_regs_status)
  );

  dmsn_window u_window (
      .clk                     (clk),
      .rst_n                   (reset_n),
      .ingress_window_valid    (ingress_window_valid),
      .ingress_window_beat     (ingress_window_beat),
      .window_hash_valid       (window_hash_valid),
      .window_hash_beat        (window_hash_beat),
      .window_hash_window_valid(window_hash_window_valid)
  );

  dmsn_hash u_hash (
      .clk                     (clk),
      .rst_n                   (reset_n),
      .window_hash_valid       (window_hash_valid),
      .window_hash_beat        (window_hash_beat),
      .window_hash_window_valid(window_hash_window_valid),
      .regs_hash_key           (regs_key),
      .bloom_hash_family       (bloom_family),
      .hash_bloom_valid        (hash_bloom_valid),
      .hash_bloom_beat         (hash_bloom_beat),
      .hash_bloom_window_valid (hash_bloom_window_valid),
      .hash_bloom_hash         (hash_bloom_hash),
      .hash_bloom_family       (hash_bloom_family)
  );

  dmsn_bloom u_bloom (
      .clk                      (clk),
      .rst_n                    (reset_n),
      .bloom_init_done          (bloom_init_done),
      .hash_bloom_valid         (hash_bloom_valid),
      .hash_bloom_beat          (hash_bloom_beat),
      .hash_bloom_window_valid  (hash_bloom_window_valid),
      .hash_bloom_hash          (hash_bloom_hash),
      .hash_bloom_family        (hash_bloom_family),
      .command_bloom_write_valid(command_bloom_write_valid),
      .command_bloom_write      (command_bloom_write),
      .bloom_command_write_ready(bloom_command_write_ready),
      .bloom_family             (bloom_family),
      .bloom_holds              (bloom_holds),
      .bloom_command_set_done   (bloom_command_set_done),
      .bloom_command_set_failed (bloom_command_set_failed),
      .bloom_collector_valid    (bloom_collector_valid),
      .bloom_collector_beat     (bloom_collector_beat),
      .bloom_collector_hit      (bloom_collector_hit),
      .bloom_collector_fail     (bloom_collector_fail),
      .regs_bloom_scrub_enable  (regs_config.scrub_enable),
      .bloom_counts             (bloom_counts),
      .bloom_causes             (bloom_causes),
      .bloom_regs_parity_event  (bloom_regs_parity_event)
  );

  dmsn_collector u_collector (
      .clk                            (clk),
      .rst_n                          (reset_n),
      .bloom_collector_valid          (bloom_collector_valid),
      .bloom_collector_beat           (bloom_collector_beat),
      .bloom_collector_hit            (bloom_collector_hit),
      .bloom_collector_fail           (bloom_collector_fail),
      .collector_ingress_credit       (collector_ingress_credit),
      .collector_ingress_lower        (collector_ingress_lower),
      .collector_ingress_lower_tag    (collector_ingress_lower_tag),
      .release_collector_free         (release_collector_free),
      .collector_tracker_valid        (collector_tracker_valid),
      .collector_tracker_candidate    (collector_tracker_candidate),
      .tracker_collector_ready        (tracker_collector_ready),
      .collector_release_policed_valid(collector_release_policed_valid),
      .collector_release_policed_tag  (collector_release_policed_tag),
      .collector_release_policed_flag (collector_release_policed_flag),
      .collector_counts               (collector_counts)
  );

  // ==========================================================================
  // Verification stage
  // ==========================================================================

  dmsn_history u_history (
      .clk                        (clk),
      .rst_n                      (reset_n),
      .ingress_history_tail_valid (ingress_history_tail_valid),
      .ingress_history_tail_line  (ingress_history_tail_line),
      .ingress_history_tail_data  (ingress_history_tail_data),
      .ingress_history_write_valid(ingress_history_write_valid),
      .ingress_history_write      (ingress_history_write),
      .ingress_history_start_valid(ingress_history_start_valid),
      .ingress_history_start_tag  (ingress_history_start_tag),
      .ingress_history_start_info (ingress_history_start_info),
      .ingress_history_end_valid  (ingress_history_end_valid),
      .ingress_history_end_tag    (ingress_history_end_tag),
      .ingress_history_end_info   (ingress_history_end_info),
      .compare_history_valid      (compare_history_valid),
      .compare_history_tag        (compare_history_tag),
      .compare_history_end_pos    (compare_history_end_pos),
      .history_compare_window     (history_compare_window),
      .history_compare_info       (history_compare_info),
      .release_history_info_tag   (release_history_info_tag),
      .history_release_info       (history_release_info),
      .release_history_read_valid (release_history_read_valid),
      .release_history_read_line  (release_history_read_line),
      .release_history_read_beat  (release_history_read_beat),
      .history_release_read_data  (history_release_read_data)
  );

  dmsn_tracker u_tracker (
      .clk                        (clk),
      .rst_n                      (reset_n),
      .tracker_init_done          (tracker_init_done),
      .regs_tracker_chain_limit   (regs_config.chain_limit),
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
      .release_tracker_drain_pair (release_tracker_drain_pair),
      .tracker_release_drain_sig  (tracker_release_drain_sig),
      .release_tracker_free_valid (release_tracker_free_valid),
      .release_tracker_free_entry (release_tracker_free_entry),
      .tracker_counts             (tracker_counts),
      .tracker_causes             (tracker_causes)
  );

  dmsn_cache u_cache (
      .clk                            (clk),
      .rst_n                          (reset_n),
      .cache_init_done                (cache_init_done),
      .tracker_cache_valid            (tracker_cache_valid),
      .tracker_cache_lookup           (tracker_cache_lookup),
      .cache_tracker_ready            (cache_tracker_ready),
      .cache_compare_lane             (cache_compare_lane),
      .command_cache_invalidate_valid (command_cache_invalidate_valid),
      .command_cache_invalidate_record(command_cache_invalidate_record),
      .cache_command_invalidate_ready (cache_command_invalidate_ready),
      .cache_command_invalidate_done  (cache_command_invalidate_done),
      .cache_axi_valid                (cache_axi_valid),
      .cache_axi_id                   (cache_axi_id),
      .cache_axi_record               (cache_axi_record),
      .axi_cache_ready                (axi_cache_ready),
      .axi_cache_valid                (axi_cache_valid),
      .axi_cache_id                   (axi_cache_id),
      .axi_cache_data                 (axi_cache_data),
      .axi_cache_last                 (axi_cache_last),
      .axi_cache_error                (axi_cache_error),
      .regs_cache_scrub_enable        (regs_config.scrub_enable),
      .cache_counts                   (cache_counts),
      .cache_causes                   (cache_causes),
      .cache_regs_parity_event        (cache_regs_parity_event),
      .cache_regs_retired             (cache_regs_retired),
      .cache_ingress_fill_pending     (cache_ingress_fill_pending),
      .cache_top_fills_valid          (cache_top_fills_valid),
      .cache_top_fills_stale          (cache_top_fills_stale)
  );

  dmsn_compare u_compare (
      .clk                    (clk),
      .rst_n                  (reset_n),
      .cache_compare_lane     (cache_compare_lane),
      .compare_history_valid  (compare_history_valid),
      .compare_history_tag    (compare_history_tag),
      .compare_history_end_pos(compare_history_end_pos),
      .history_compare_window (history_compare_window),
      .history_compare_info   (history_compare_info),
      .compare_tracker_result (compare_tracker_result)
  );

  dmsn_release u_release (
      .clk                             (clk),
      .rst_n                           (reset_n),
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
      .tracker_release_drain_sig       (tracker_release_drain_sig),
      .release_tracker_free_valid      (release_tracker_free_valid),
      .release_tracker_free_entry      (release_tracker_free_entry),
      .release_collector_free          (release_collector_free),
      .collector_release_policed_valid (collector_release_policed_valid),
      .collector_release_policed_tag   (collector_release_policed_tag),
      .collector_release_policed_flag  (collector_release_policed_flag),
      .ingress_release_start           (ingress_history_start_valid),
      .ingress_release_beat_written    (ingress_history_write_valid),
      .release_history_info_tag        (release_history_info_tag),
      .history_release_info            (history_release_info),
      .release_history_read_valid      (release_history_read_valid),
      .release_history_read_line       (release_history_read_line),
      .release_history_read_beat       (release_history_read_beat),
      .history_release_read_data       (history_release_read_data),
      .release_ingress_tag_free        (release_ingress_tag_free),
      .release_ingress_lines_free_valid(release_ingress_lines_free_valid),
      .release_ingress_lines_free_count(release_ingress_lines_free_count),
      .release_ingress_settle_valid    (release_ingress_settle_valid),
      .release_ingress_settle_tag      (release_ingress_settle_tag),
      .release_ingress_settle_beats    (release_ingress_settle_beats),
      .command_release_current_gen     (command_ingress_generation),
      .release_regs_oldest_gen         (release_regs_oldest_gen),
      .release_counts                  (release_counts)
  );

  // ==========================================================================
  // Control: command engine, AXI read ports, registers
  // ==========================================================================

  dmsn_command u_command (
      .clk                            (clk),
      .rst_n                          (reset_n),
      .init_done                      (init_done),
      .regs_config                    (regs_config),
      .regs_command_restart           (regs_command_restart),
      .command_regs_status            (command_regs_status),
      .regs_command_key               (regs_key),
      .regs_command_key_flush         (regs_command_key_flush),
      .command_regs_key_claim         (command_regs_key_claim),
      .bloom_command_family           (bloom_family),
      .bloom_command_holds            (bloom_holds),
      .command_axi_valid              (command_axi_valid),
      .command_axi_addr               (command_axi_addr),
      .command_axi_len                (command_axi_len),
      .axi_command_ready              (axi_command_ready),
      .axi_command_valid              (axi_command_valid),
      .axi_command_data               (axi_command_data),
      .axi_command_last               (axi_command_last),
      .axi_command_error              (axi_command_error),
      .command_bloom_write_valid      (command_bloom_write_valid),
      .command_bloom_write            (command_bloom_write),
      .bloom_command_write_ready      (bloom_command_write_ready),
      .bloom_command_set_done         (bloom_command_set_done),
      .bloom_command_set_failed       (bloom_command_set_failed),
      .command_tracker_valid          (command_tracker_valid),
      .command_tracker_request        (command_tracker_request),
      .tracker_command_ready          (tracker_command_ready),
      .tracker_command_read_valid     (tracker_command_read_valid),
      .tracker_command_read_data      (tracker_command_read_data),
      .command_cache_invalidate_valid (command_cache_invalidate_valid),
      .command_cache_invalidate_record(command_cache_invalidate_record),
      .cache_command_invalidate_ready (cache_command_invalidate_ready),
      .cache_command_invalidate_done  (cache_command_invalidate_done),
      .command_ingress_generation     (command_ingress_generation),
      .command_ingress_map            (command_ingress_map),
      .ingress_command_map_active     (ingress_command_map_active),
      .command_counts                 (command_counts),
      .command_causes                 (command_causes),
      .command_top_descriptor_taken   (command_top_descriptor_taken),
      .command_top_opcode             (command_top_opcode),
      .command_top_rebuilding         (command_top_rebuilding)
  );

  // Channel 0 carries the ring reads beside its fills
  dmsn_axi_read #(
      .CHANNEL(0),
      .ID_BITS(AXI_ID_BITS)
  ) u_axi_read (
      .clk                (clk),
      .rst_n              (reset_n),
      .regs_axi_table_base(regs_config.table_base),
      .cache_axi_valid    (cache_axi_valid[0]),
      .cache_axi_id       (cache_axi_id[0]),
      .cache_axi_record   (cache_axi_record[0]),
      .axi_cache_ready    (axi_cache_ready[0]),
      .axi_cache_valid    (axi_cache_valid[0]),
      .axi_cache_id       (axi_cache_id[0]),
      .axi_cache_data     (axi_cache_data[0]),
      .axi_cache_last     (axi_cache_last[0]),
      .axi_cache_error    (axi_cache_error[0]),
      .command_axi_valid  (command_axi_valid),
      .command_axi_addr   (command_axi_addr),
      .command_axi_len    (command_axi_len),
      .axi_command_ready  (axi_command_ready),
      .axi_command_valid  (axi_command_valid),
      .axi_command_data   (axi_command_data),
      .axi_command_last   (axi_command_last),
      .axi_command_error  (axi_command_error),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .axi_counts         (channel_counts[0]),
      .axi_causes         (channel_causes[0])
  );

  // Channel 1 reads the odd records and no ring
  if (CHANNELS > 1) begin : g_channel1
    wire                     ring_ready_unused;
    wire                     ring_valid_unused;
    wire [AXI_DATA_BITS-1:0] ring_data_unused;
    wire                     ring_last_unused;
    wire                     ring_error_unused;

    dmsn_axi_read #(
        .CHANNEL(1),
        .ID_BITS(AXI1_ID_BITS)
    ) u_axi_read1 (
        .clk                (clk),
        .rst_n              (reset_n),
        .regs_axi_table_base(regs_config.table_base1),
        .cache_axi_valid    (cache_axi_valid[1]),
        .cache_axi_id       (cache_axi_id[1]),
        .cache_axi_record   (cache_axi_record[1]),
        .axi_cache_ready    (axi_cache_ready[1]),
        .axi_cache_valid    (axi_cache_valid[1]),
        .axi_cache_id       (axi_cache_id[1]),
        .axi_cache_data     (axi_cache_data[1]),
        .axi_cache_last     (axi_cache_last[1]),
        .axi_cache_error    (axi_cache_error[1]),
        .command_axi_valid  (1'b0),
        .command_axi_addr   ('0),
        .command_axi_len    ('0),
        .axi_command_ready  (ring_ready_unused),
        .axi_command_valid  (ring_valid_unused),
        .axi_command_data   (ring_data_unused),
        .axi_command_last   (ring_last_unused),
        .axi_command_error  (ring_error_unused),
        .m_axi_arid         (m_axi1_arid),
        .m_axi_araddr       (m_axi1_araddr),
        .m_axi_arlen        (m_axi1_arlen),
        .m_axi_arsize       (m_axi1_arsize),
        .m_axi_arburst      (m_axi1_arburst),
        .m_axi_arcache      (m_axi1_arcache),
        .m_axi_arprot       (m_axi1_arprot),
        .m_axi_arvalid      (m_axi1_arvalid),
        .m_axi_arready      (m_axi1_arready),
        .m_axi_rid          (m_axi1_rid),
        .m_axi_rdata        (m_axi1_rdata),
        .m_axi_rresp        (m_axi1_rresp),
        .m_axi_rlast        (m_axi1_rlast),
        .m_axi_rvalid       (m_axi1_rvalid),
        .m_axi_rready       (m_axi1_rready),
        .axi_counts         (channel_counts[1]),
        .axi_causes         (channel_causes[1])
    );
  end else begin : g_one_channel
    wire channel1_unused;

    assign m_axi1_arid = '0;
    assign m_axi1_araddr = '0;
    assign m_axi1_arlen = '0;
    assign m_axi1_arsize = '0;
    assign m_axi1_arburst = '0;
    assign m_axi1_arcache = '0;
    assign m_axi1_arprot = '0;
    assign m_axi1_arvalid = 1'b0;
    assign m_axi1_rready = 1'b0;
    assign channel1_unused = ^{
      m_axi1_arready,
      m_axi1_rid,
      m_axi1_rdata,
      m_axi1_rresp,
      m_axi1_rlast,
      m_axi1_rvalid,
      regs_config.table_base1
    };
  end

  // The channels step disjoint counters, so their steps merge by OR
  always_comb begin
    axi_counts = '0;
    axi_causes = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      axi_counts |= channel_counts[c];
      axi_causes |= channel_causes[c];
    end
  end

  assign all_counts = ingress_counts | bloom_counts | collector_counts | tracker_counts
                    | cache_counts | release_counts | command_counts | axi_counts;
  assign all_causes = ingress_causes | bloom_causes | tracker_causes | cache_causes
                    | command_causes | axi_causes;

  dmsn_regs u_regs (
      .clk                    (clk),
      .rst_n                  (reset_n),
      .s_axil_awaddr          (s_axil_awaddr),
      .s_axil_awprot          (s_axil_awprot),
      .s_axil_awvalid         (s_axil_awvalid),
      .s_axil_awready         (s_axil_awready),
      .s_axil_wdata           (s_axil_wdata),
      .s_axil_wstrb           (s_axil_wstrb),
      .s_axil_wvalid          (s_axil_wvalid),
      .s_axil_wready          (s_axil_wready),
      .s_axil_bresp           (s_axil_bresp),
      .s_axil_bvalid          (s_axil_bvalid),
      .s_axil_bready          (s_axil_bready),
      .s_axil_araddr          (s_axil_araddr),
      .s_axil_arprot          (s_axil_arprot),
      .s_axil_arvalid         (s_axil_arvalid),
      .s_axil_arready         (s_axil_arready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp),
      .s_axil_rvalid          (s_axil_rvalid),
      .s_axil_rready          (s_axil_rready),
      .init_done              (init_done),
      .regs_config            (regs_config),
      .regs_command_restart   (regs_command_restart),
      .command_regs_status    (command_regs_status),
      .regs_key               (regs_key),
      .regs_command_key_flush (regs_command_key_flush),
      .command_regs_key_claim (command_regs_key_claim),
      .bloom_regs_family      (bloom_family),
      .bloom_regs_holds       (bloom_holds),
      .release_regs_oldest_gen(release_regs_oldest_gen),
      .reassembly_regs_status (reassembly_regs_status),
      .counts                 (all_counts),
      .causes                 (all_causes),
      .bloom_regs_parity_event(bloom_regs_parity_event),
      .cache_regs_parity_event(cache_regs_parity_event),
      .cache_regs_retired     (cache_regs_retired),
      .irq                    (irq)
  );

endmodule
