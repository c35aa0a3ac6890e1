// ============================================================================
// dmsn_command_checker.sv : command engine assertions
// ============================================================================

module dmsn_command_checker
  import dmsn_pkg::*;
  import dmsn_command_pkg::*;
#(
    parameter int COUNT_BITS = $clog2(PREFETCH_DEPTH + 1),
    parameter int OUTSTANDING_BITS = $clog2(2 * PREFETCH_DEPTH + 1)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      init_done,
    input logic                                      engine_enable,
    input logic                                      command_axi_valid,
    input logic               [   AXI_ADDR_BITS-1:0] command_axi_addr,
    input logic               [                 7:0] command_axi_len,
    input logic                                      axi_command_ready,
    input logic                                      command_bloom_write_valid,
    input filter_write_t                             command_bloom_write,
    input logic                                      bloom_command_write_ready,
    input logic                                      command_tracker_valid,
    input bucket_request_t                           command_tracker_request,
    input logic                                      tracker_command_ready,
    input logic                                      command_cache_invalidate_valid,
    input record_t                                   command_cache_invalidate_record,
    input logic                                      cache_command_invalidate_ready,
    input logic                                      engine_fetch_pop,
    input descriptor_fields_t                        descriptor_fields,
    input logic                                      descriptor_failed,
    input engine_status_t                            command_regs_status,
    input logic                                      buffer_push,
    input logic               [      COUNT_BITS-1:0] buffer_count_q,
    input logic               [      COUNT_BITS-1:0] reserved_q,
    input logic               [OUTSTANDING_BITS-1:0] outstanding_q,
    input logic                                      axi_command_valid
);

  localparam logic [COUNT_BITS-1:0] DEPTH_COUNT = COUNT_BITS'(PREFETCH_DEPTH);
  localparam logic [15:0] EXTENSION_COUNT = 16'(EXTENSION_ROWS);
  localparam logic [7:0] CLASS_COUNT = 8'(CLASSES);

  // Handshakes
  dmsn_handshake_checker #(
      .WIDTH(AXI_ADDR_BITS + 8)
  ) u_ring_request (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (command_axi_valid),
      .ready  (axi_command_ready),
      .payload({command_axi_addr, command_axi_len})
  );

  dmsn_handshake_checker #(
      .WIDTH($bits(filter_write_t))
  ) u_filter_write (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (command_bloom_write_valid),
      .ready  (bloom_command_write_ready),
      .payload(command_bloom_write)
  );

  dmsn_handshake_checker #(
      .WIDTH($bits(bucket_request_t))
  ) u_bucket_request (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (command_tracker_valid),
      .ready  (tracker_command_ready),
      .payload(command_tracker_request)
  );

  dmsn_handshake_checker #(
      .WIDTH(RECORD_BITS)
  ) u_invalidate (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (command_cache_invalidate_valid),
      .ready  (cache_command_invalidate_ready),
      .payload(command_cache_invalidate_record)
  );

  // Every filter write of an ADD follows a row write accepted for that ADD
  logic link_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_seen_q <= 1'b0;
    end else if (engine_fetch_pop) begin
      link_seen_q <= 1'b0;
    end else if (command_tracker_valid && tracker_command_ready && command_tracker_request.write) begin
      link_seen_q <= 1'b1;
    end
  end

  add_filter_after_link :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_bloom_write_valid && (descriptor_fields.opcode == 8'(OP_ADD)) |-> link_seen_q);

  // ==========================================================================
  // Failing descriptors leave the tables alone
  // ==========================================================================

  logic effect;
  logic effect_seen_q;

  assign effect = (command_tracker_valid && tracker_command_ready && command_tracker_request.write)
               || (command_bloom_write_valid && bloom_command_write_ready)
               || (command_cache_invalidate_valid && cache_command_invalidate_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      effect_seen_q <= 1'b0;
    end else if (engine_fetch_pop) begin
      effect_seen_q <= 1'b0;
    end else if (effect) begin
      effect_seen_q <= 1'b1;
    end
  end

  fail_before_effects :
  assert property (@(posedge clk) disable iff (!rst_n)
    descriptor_failed |-> !effect_seen_q && !effect);

  // Field faults, worked out apart from the engine's own checks
  logic [7:0] opcode;
  logic       new_row;
  logic       row_unlink;
  logic       home_row;
  logic       row_named;
  logic       head_named;
  logic       flags_fault;
  logic       class_fault;
  logic       row_fault;
  logic       field_fault;

  always_comb begin
    opcode = descriptor_fields.opcode;
    new_row = descriptor_fields.flags[FLAG_NEW_ROW];
    row_unlink = descriptor_fields.flags[FLAG_ROW_UNLINK];
    home_row = (descriptor_fields.row == ROW_NONE);
    row_named = home_row || (descriptor_fields.row < EXTENSION_COUNT);
    head_named = (descriptor_fields.head == ROW_NONE) || (descriptor_fields.head < EXTENSION_COUNT);
    flags_fault = (descriptor_fields.flags[7:4] != '0)
               || (new_row && (opcode != 8'(OP_ADD) || home_row))
               || (row_unlink && (opcode != 8'(OP_UNLINK) || home_row));
    class_fault = (descriptor_fields.class_index >= CLASS_COUNT)
               && (opcode != 8'(OP_NOP)) && (opcode != 8'(OP_DELETE));
    row_fault = ((opcode == 8'(OP_ADD)) && (!row_named || (new_row && !head_named)))
             || ((opcode == 8'(OP_UNLINK)) && (!row_named || (row_unlink && !head_named)));
    field_fault = descriptor_fields.read_error || (opcode > 8'(OP_SWAP)) || flags_fault
               || class_fault || row_fault;
  end

  no_table_write_on_field_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_tracker_valid && command_tracker_request.write |-> !field_fault);

  no_filter_write_on_field_fault :
  assert property (@(posedge clk) disable iff (!rst_n) command_bloom_write_valid |-> !field_fault);

  row_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_tracker_valid |-> int'(command_tracker_request.row) < ROWS);

  // A stopped engine always shows its error code
  stopped_with_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_regs_status.state == ENGINE_STOPPED |-> command_regs_status.error != ERR_NONE);

  // Nothing runs before the initialization sweep is done
  quiet_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !init_done |-> !command_axi_valid && !command_tracker_valid && !command_bloom_write_valid
                   && !command_cache_invalidate_valid);

  start_only_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_fetch_pop |-> init_done && engine_enable);

  // Prefetch buffer and ring read accounting
  buffer_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_push |-> buffer_count_q < DEPTH_COUNT);

  reservation_covers_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_count_q <= reserved_q);

  beat_was_requested :
  assert property (@(posedge clk) disable iff (!rst_n) axi_command_valid |-> outstanding_q != '0);

endmodule

bind dmsn_command dmsn_command_checker u_command_checker (
    .clk                            (clk),
    .rst_n                          (rst_n),
    .init_done                      (init_done),
    .engine_enable                  (regs_config.engine_enable),
    .command_axi_valid              (command_axi_valid),
    .command_axi_addr               (command_axi_addr),
    .command_axi_len                (command_axi_len),
    .axi_command_ready              (axi_command_ready),
    .command_bloom_write_valid      (command_bloom_write_valid),
    .command_bloom_write            (command_bloom_write),
    .bloom_command_write_ready      (bloom_command_write_ready),
    .command_tracker_valid          (command_tracker_valid),
    .command_tracker_request        (command_tracker_request),
    .tracker_command_ready          (tracker_command_ready),
    .command_cache_invalidate_valid (command_cache_invalidate_valid),
    .command_cache_invalidate_record(command_cache_invalidate_record),
    .cache_command_invalidate_ready (cache_command_invalidate_ready),
    .engine_fetch_pop               (engine_fetch_pop),
    .descriptor_fields              (descriptor_q.fields),
    .descriptor_failed              (command_causes[CAUSE_DESCRIPTOR_FAILED]),
    .command_regs_status            (command_regs_status),
    .buffer_push                    (u_fetch.buffer_push),
    .buffer_count_q                 (u_fetch.buffer_count_q),
    .reserved_q                     (u_fetch.reserved_q),
    .outstanding_q                  (u_fetch.outstanding_q),
    .axi_command_valid              (axi_command_valid)
);

// ============================================================================
// Cover points
// ============================================================================

// The cover points keep a module of their own beside the assertions, so that
// either can gain ports without touching the other
// verilator lint_off DECLFILENAME
module dmsn_command_cover
  import dmsn_pkg::*;
  import dmsn_command_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic           [7:0] descriptor_opcode,
    input logic           [7:0] descriptor_flags,
    input logic                 descriptor_done,
    input logic                 descriptor_failed,
    input logic                 restart,
    input engine_status_t       status
);

  logic done_add;
  logic done_unlink;

  assign done_add    = descriptor_done && (descriptor_opcode == 8'(OP_ADD));
  assign done_unlink = descriptor_done && (descriptor_opcode == 8'(OP_UNLINK));

  // Opcodes completed
  done_nop :
  cover property (@(posedge clk) disable iff (!rst_n)
    descriptor_done && (descriptor_opcode == 8'(OP_NOP)));

  done_add_home_row :
  cover property (@(posedge clk) disable iff (!rst_n) done_add && !descriptor_flags[FLAG_NEW_ROW]);

  done_add_new_row :
  cover property (@(posedge clk) disable iff (!rst_n) done_add && descriptor_flags[FLAG_NEW_ROW]);

  done_delete :
  cover property (@(posedge clk) disable iff (!rst_n)
    descriptor_done && (descriptor_opcode == 8'(OP_DELETE)));

  done_unlink_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
    done_unlink && !descriptor_flags[FLAG_ROW_UNLINK]);

  done_unlink_row :
  cover property (@(posedge clk) disable iff (!rst_n)
    done_unlink && descriptor_flags[FLAG_ROW_UNLINK]);

  done_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n)
    descriptor_done && (descriptor_opcode == 8'(OP_REBUILD)));

  done_insert :
  cover property (@(posedge clk) disable iff (!rst_n)
    descriptor_done && (descriptor_opcode == 8'(OP_INSERT)));

  done_swap :
  cover property (@(posedge clk) disable iff (!rst_n)
    descriptor_done && (descriptor_opcode == 8'(OP_SWAP)));

  done_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
    descriptor_done && descriptor_flags[FLAG_COMMIT]);

  // Failure codes, as STATUS.ERROR shows them the cycle after the failure
  failed_opcode :
  cover property (@(posedge clk) disable iff (!rst_n) descriptor_failed ##1 4'(status.error) == 4'd1);

  failed_head :
  cover property (@(posedge clk) disable iff (!rst_n) descriptor_failed ##1 4'(status.error) == 4'd2);

  failed_generation :
  cover property (@(posedge clk) disable iff (!rst_n) descriptor_failed ##1 4'(status.error) == 4'd3);

  failed_ring_read :
  cover property (@(posedge clk) disable iff (!rst_n) descriptor_failed ##1 4'(status.error) == 4'd4);

  failed_full :
  cover property (@(posedge clk) disable iff (!rst_n) descriptor_failed ##1 4'(status.error) == 4'd5);

  failed_not_found :
  cover property (@(posedge clk) disable iff (!rst_n) descriptor_failed ##1 4'(status.error) == 4'd6);

  failed_class :
  cover property (@(posedge clk) disable iff (!rst_n) descriptor_failed ##1 4'(status.error) == 4'd7);

  failed_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n) descriptor_failed ##1 4'(status.error) == 4'd8);

  failed_flags :
  cover property (@(posedge clk) disable iff (!rst_n) descriptor_failed ##1 4'(status.error) == 4'd9);

  failed_row :
  cover property (@(posedge clk) disable iff (!rst_n)
    descriptor_failed ##1 4'(status.error) == 4'd10);

  // Engine control
  restart_after_failure :
  cover property (@(posedge clk) disable iff (!rst_n)
    restart && (status.state == ENGINE_STOPPED) && (4'(status.error) != 4'd0));

endmodule
// verilator lint_on DECLFILENAME

bind dmsn_command dmsn_command_cover u_command_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .descriptor_opcode(descriptor_q.fields.opcode),
    .descriptor_flags (descriptor_q.fields.flags),
    .descriptor_done  (command_counts[COUNT_DESCRIPTORS_DONE] != '0),
    .descriptor_failed(command_counts[COUNT_DESCRIPTORS_FAILED] != '0),
    .restart          (regs_command_restart),
    .status           (command_regs_status)
);
