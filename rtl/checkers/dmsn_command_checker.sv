// ============================================================================
// dmsn_command_checker.sv : command engine assertions
// ============================================================================

module dmsn_command_checker
  import dmsn_pkg::*;
  import dmsn_command_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   init_done,
    input logic                                   engine_enable,
    input logic                                   command_axi_valid,
    input logic               [AXI_ADDR_BITS-1:0] command_axi_addr,
    input logic               [              7:0] command_axi_len,
    input logic                                   axi_command_ready,
    input logic                                   command_bloom_write_valid,
    input filter_write_t                          command_bloom_write,
    input logic                                   bloom_command_write_ready,
    input logic                                   bloom_command_set_done,
    input logic                                   bloom_command_set_failed,
    input logic                                   command_tracker_valid,
    input bucket_request_t                        command_tracker_request,
    input logic                                   tracker_command_ready,
    input logic                                   command_cache_invalidate_valid,
    input record_t                                command_cache_invalidate_record,
    input logic                                   cache_command_invalidate_ready,
    input logic                                   engine_fetch_pop,
    input descriptor_fields_t                     descriptor_fields,
    input logic                                   descriptor_failed,
    input engine_status_t                         command_regs_status,
    input logic                                   key_flush,
    input bank_flags_t                            key_claim,
    input filter_flags_t                          bloom_family,
    input filter_flags_t                          bloom_holds,
    input filter_t                                spare,
    input logic                                   descriptor_done,
    input logic                                   row_in_use
);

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

  // ==========================================================================
  // Filter writes, families and bank claims
  // ==========================================================================

  logic set_valid;
  logic clear_valid;
  logic family_valid;

  assign set_valid    = command_bloom_write_valid && (command_bloom_write.op == FILTER_SET);
  assign clear_valid  = command_bloom_write_valid && (command_bloom_write.op == FILTER_CLEAR);
  assign family_valid = command_bloom_write_valid && (command_bloom_write.op == FILTER_FAMILY);

  // A set never waits on a clear, which keeps every ADD within its cost
  set_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid |-> bloom_command_write_ready);

  set_with_filter_family :
  assert property (@(posedge clk) disable iff (!rst_n)
    set_valid |-> command_bloom_write.family == bloom_family[command_bloom_write.filter]);

  set_bank_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
    set_valid |-> key_claim[command_bloom_write.family]);

  family_only_empty_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
    family_valid |-> (command_bloom_write.filter == spare) && !bloom_holds[spare]);

  clear_only_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear_valid |-> (command_bloom_write.filter == spare) && bloom_holds[spare]);

  // The buffer holds hashes of the old key in a key flush cycle
  no_take_in_key_flush :
  assert property (@(posedge clk) disable iff (!rst_n) key_flush |-> !engine_fetch_pop);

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

  // A set refused on parity fails its descriptor after the effects
  fail_before_effects :
  assert property (@(posedge clk) disable iff (!rst_n)
    descriptor_failed && (command_regs_status.error != ERR_PARITY) |-> !effect_seen_q && !effect);

  // ==========================================================================
  // Set reports
  // ==========================================================================

  localparam int SETS_BITS = 2;
  localparam logic [SETS_BITS-1:0] SETS_IN_FLIGHT = 2'd2;

  logic                 set_accept;
  logic [SETS_BITS-1:0] sets_pending_q;
  logic                 refused_seen_q;
  logic                 completion;

  assign set_accept = set_valid && bloom_command_write_ready;
  assign completion = descriptor_done || descriptor_failed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sets_pending_q <= '0;
      refused_seen_q <= 1'b0;
    end else begin
      sets_pending_q <= sets_pending_q + SETS_BITS'(set_accept) - SETS_BITS'(bloom_command_set_done);
      if (engine_fetch_pop) begin
        refused_seen_q <= 1'b0;
      end else if (bloom_command_set_done && bloom_command_set_failed) begin
        refused_seen_q <= 1'b1;
      end
    end
  end

  set_reported_after_two :
  assert property (@(posedge clk) disable iff (!rst_n) set_accept |-> ##2 bloom_command_set_done);

  report_follows_set :
  assert property (@(posedge clk) disable iff (!rst_n) bloom_command_set_done |-> $past(
      set_accept, 2
  ));

  sets_in_flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) sets_pending_q <= SETS_IN_FLIGHT);

  no_completion_with_set_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    completion |-> (sets_pending_q == '0) && !set_accept);

  refused_set_fails_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) descriptor_done |-> !refused_seen_q);

  parity_failure_has_refused_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    descriptor_failed && (command_regs_status.error == ERR_PARITY) |-> refused_seen_q);

  // Field faults, worked out apart from the engine's own checks
  logic [7:0] opcode;
  logic       new_row;
  logic       row_unlink;
  logic       home_row;
  logic       row_named;
  logic       head_named;
  logic       row_taken;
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
    row_taken = !home_row && row_named && row_in_use;
    flags_fault = (descriptor_fields.flags[7:5] != '0)
               || (new_row && (opcode != 8'(OP_ADD) || home_row))
               || (row_unlink && (opcode != 8'(OP_UNLINK) || home_row))
               || (descriptor_fields.flags[FLAG_FAMILY] && opcode != 8'(OP_REBUILD));
    class_fault = (descriptor_fields.class_index >= CLASS_COUNT)
               && (opcode != 8'(OP_NOP)) && (opcode != 8'(OP_DELETE));
    row_fault = ((opcode == 8'(OP_ADD)) && (!row_named || (new_row && (!head_named || row_taken))))
             || ((opcode == 8'(OP_UNLINK))
                 && (!row_named || (row_unlink && (!head_named || !row_taken))));
    field_fault = descriptor_fields.read_error || (opcode > 8'(OP_SWAP)) || flags_fault
               || class_fault || row_fault;
  end

  // Row ownership only changes as a descriptor completes
  new_row_done_on_free_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    descriptor_done && (opcode == 8'(OP_ADD)) && new_row |-> !row_taken);

  row_unlink_done_on_used_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    descriptor_done && (opcode == 8'(OP_UNLINK)) && row_unlink |-> row_taken);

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
    .bloom_command_set_done         (bloom_command_set_done),
    .bloom_command_set_failed       (bloom_command_set_failed),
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
    .key_flush                      (regs_command_key_flush),
    .key_claim                      (command_regs_key_claim),
    .bloom_family                   (bloom_command_family),
    .bloom_holds                    (bloom_command_holds),
    .spare                          (spare_q),
    .descriptor_done                (command_counts[COUNT_DESCRIPTORS_DONE] != '0),
    .row_in_use                     (row_used)
);
