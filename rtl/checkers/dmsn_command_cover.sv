// ============================================================================
// dmsn_command_cover.sv : command engine cover points
// ============================================================================

module dmsn_command_cover
  import dmsn_pkg::*;
  import dmsn_command_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input descriptor_fields_t descriptor,
    input logic               descriptor_done,
    input logic               descriptor_failed,
    input logic               restart,
    input engine_status_t     status,
    input logic               take,
    input logic               executing,
    input logic               key_flush,
    input logic               buffer_filled,
    input logic               rebuilding,
    input class_t             rebuild_class,
    input filter_t            spare,
    input filter_flags_t      bloom_holds,
    input logic               filter_write_valid,
    input filter_write_t      filter_write,
    input logic               filter_write_ready,
    input logic               set_done,
    input logic               set_failed,
    input logic               row_in_use
);

  localparam logic [15:0] EXTENSION_COUNT = 16'(EXTENSION_ROWS);

  logic [7:0] descriptor_opcode;
  logic [7:0] descriptor_flags;

  assign descriptor_opcode = descriptor.opcode;
  assign descriptor_flags  = descriptor.flags;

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

  failed_parity :
  cover property (@(posedge clk) disable iff (!rst_n)
    descriptor_failed ##1 4'(status.error) == 4'd11);

  // Parity failures by descriptor shape
  failed_parity_add_new_row :
  cover property (@(posedge clk) disable iff (!rst_n)
    descriptor_failed && (descriptor_opcode == 8'(OP_ADD)) && descriptor_flags[FLAG_NEW_ROW]
    && (status.error == ERR_PARITY));

  failed_parity_insert :
  cover property (@(posedge clk) disable iff (!rst_n)
    descriptor_failed && (descriptor_opcode == 8'(OP_INSERT)) && (status.error == ERR_PARITY));

  // The live set passes and the spare's set of the same ADD is refused
  set_refused_after_passed :
  cover property (@(posedge clk) disable iff (!rst_n)
    set_done && !set_failed && (descriptor_opcode == 8'(OP_ADD)) ##1 set_done && set_failed);

  // Key flushes
  key_flush_with_prefetch :
  cover property (@(posedge clk) disable iff (!rst_n) key_flush && buffer_filled);

  key_flush_while_executing :
  cover property (@(posedge clk) disable iff (!rst_n) key_flush && executing);

  // Rebuild and the spare's clear
  logic rebuild_waited_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_waited_q <= 1'b0;
    end else if (take) begin
      rebuild_waited_q <= 1'b0;
    end else if (executing && descriptor_opcode == 8'(OP_REBUILD) && bloom_holds[spare]) begin
      rebuild_waited_q <= 1'b1;
    end
  end

  done_rebuild_after_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
    descriptor_done && (descriptor_opcode == 8'(OP_REBUILD)) && rebuild_waited_q);

  done_rebuild_family_b :
  cover property (@(posedge clk) disable iff (!rst_n)
    descriptor_done && (descriptor_opcode == 8'(OP_REBUILD)) && descriptor_flags[FLAG_FAMILY]);

  done_add_rebuilding_class :
  cover property (@(posedge clk) disable iff (!rst_n)
    done_add && rebuilding && (descriptor.class_index[CLASS_BITS-1:0] == rebuild_class));

  // A background clear runs from its request until its filter holds no bits
  logic    clear_seen_q;
  filter_t clear_filter_q;
  logic    clear_running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_seen_q   <= 1'b0;
      clear_filter_q <= '0;
    end else if (filter_write_valid && filter_write_ready && filter_write.op == FILTER_CLEAR) begin
      clear_seen_q   <= 1'b1;
      clear_filter_q <= filter_write.filter;
    end else if (!bloom_holds[clear_filter_q]) begin
      clear_seen_q <= 1'b0;
    end
  end

  assign clear_running = clear_seen_q && bloom_holds[clear_filter_q];

  done_add_during_clear :
  cover property (@(posedge clk) disable iff (!rst_n) done_add && clear_running);

  // ROW failures on the in-use bits alone. The bit is the one of the
  // descriptor's row, as the engine reads it.
  logic rows_named;

  assign rows_named = (descriptor.row < EXTENSION_COUNT)
                   && ((descriptor.head == ROW_NONE) || (descriptor.head < EXTENSION_COUNT));

  failed_row_in_use :
  cover property (@(posedge clk) disable iff (!rst_n)
    descriptor_failed && (descriptor_opcode == 8'(OP_ADD)) && descriptor_flags[FLAG_NEW_ROW]
    && rows_named && row_in_use ##1 4'(status.error) == 4'd10);

  failed_row_unlink_free :
  cover property (@(posedge clk) disable iff (!rst_n)
    descriptor_failed && (descriptor_opcode == 8'(OP_UNLINK)) && descriptor_flags[FLAG_ROW_UNLINK]
    && rows_named && !row_in_use ##1 4'(status.error) == 4'd10);

  // Engine control
  restart_after_failure :
  cover property (@(posedge clk) disable iff (!rst_n)
    restart && (status.state == ENGINE_STOPPED) && (4'(status.error) != 4'd0));

endmodule

bind dmsn_command dmsn_command_cover u_command_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .descriptor        (descriptor_q.fields),
    .descriptor_done   (command_counts[COUNT_DESCRIPTORS_DONE] != '0),
    .descriptor_failed (command_counts[COUNT_DESCRIPTORS_FAILED] != '0),
    .restart           (regs_command_restart),
    .status            (command_regs_status),
    .take              (engine_fetch_pop),
    .executing         (executing),
    .key_flush         (regs_command_key_flush),
    .buffer_filled     (fetch_engine_valid),
    .rebuilding        (rebuilding_q),
    .rebuild_class     (rebuild_class_q),
    .spare             (spare_q),
    .bloom_holds       (bloom_command_holds),
    .filter_write_valid(command_bloom_write_valid),
    .filter_write      (command_bloom_write),
    .filter_write_ready(bloom_command_write_ready),
    .set_done          (bloom_command_set_done),
    .set_failed        (bloom_command_set_failed),
    .row_in_use        (row_used)
);
