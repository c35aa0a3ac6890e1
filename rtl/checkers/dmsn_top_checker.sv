// ============================================================================
// dmsn_top_checker.sv : cover points that span several units
// ============================================================================

module dmsn_top_checker
  import dmsn_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       reset_n,
    input logic                       init_done,
    input logic                       in_packet,
    input logic                       ingress_window_valid,
    input logic                       window_hash_valid,
    input logic                       hash_bloom_valid,
    input logic                       bloom_collector_valid,
    input logic                       m_axis_tvalid,
    input logic                       engine_fetch_pop,
    input logic           [      7:0] descriptor_opcode,
    input counter_steps_t             command_counts,
    input engine_status_t             command_regs_status,
    input filter_map_t                ingress_command_map_active,
    input logic           [FILLS-1:0] fill_valid_q,
    input logic           [FILLS-1:0] fill_stale_q,
    input logic                       rebuilding,
    input logic                       key_flush
);

  // ==========================================================================
  // Descriptor in execution
  // ==========================================================================

  logic executing_q;
  logic front_busy;
  logic fill_turned_stale;
  logic [FILLS-1:0] stale_before_q;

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
  // Reset
  // ==========================================================================

  reset_under_traffic :
  cover property (@(posedge clk) reset_n && init_done && (in_packet || m_axis_tvalid) ##1 !rst_n);

  reset_during_rebuild :
  cover property (@(posedge clk) reset_n && init_done && rebuilding && in_packet ##1 !rst_n);

endmodule

bind dmsn_top dmsn_top_checker u_top_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .reset_n                   (reset_n),
    .init_done                 (init_done),
    .in_packet                 (u_ingress.in_packet_q),
    .ingress_window_valid      (ingress_window_valid),
    .window_hash_valid         (window_hash_valid),
    .hash_bloom_valid          (hash_bloom_valid),
    .bloom_collector_valid     (bloom_collector_valid),
    .m_axis_tvalid             (m_axis_tvalid),
    .engine_fetch_pop          (u_command.engine_fetch_pop),
    .descriptor_opcode         (u_command.descriptor_q.fields.opcode),
    .command_counts            (command_counts),
    .command_regs_status       (command_regs_status),
    .ingress_command_map_active(ingress_command_map_active),
    .fill_valid_q              (u_cache.fill_valid_q),
    .fill_stale_q              (u_cache.fill_stale_q),
    .rebuilding                (u_command.rebuilding_q),
    .key_flush                 (regs_command_key_flush)
);
