// ============================================================================
// dmsn_command.sv : descriptor ring command engine
// ============================================================================

module dmsn_command
  import dmsn_pkg::*;
  import dmsn_command_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                init_done,
    input  config_t                             regs_config,
    input  logic                                regs_command_restart,
    output engine_status_t                      command_regs_status,
    input  key_banks_t                          regs_command_key,
    input  logic                                regs_command_key_flush,
    output bank_flags_t                         command_regs_key_claim,
    input  filter_flags_t                       bloom_command_family,
    input  filter_flags_t                       bloom_command_holds,
    output logic                                command_axi_valid,
    output logic            [AXI_ADDR_BITS-1:0] command_axi_addr,
    output logic            [              7:0] command_axi_len,
    input  logic                                axi_command_ready,
    input  logic                                axi_command_valid,
    input  logic            [AXI_DATA_BITS-1:0] axi_command_data,
    input  logic                                axi_command_last,
    input  logic                                axi_command_error,
    output logic                                command_bloom_write_valid,
    output filter_write_t                       command_bloom_write,
    input  logic                                bloom_command_write_ready,
    input  logic                                bloom_command_set_done,
    input  logic                                bloom_command_set_failed,
    output logic                                command_tracker_valid,
    output bucket_request_t                     command_tracker_request,
    input  logic                                tracker_command_ready,
    input  logic                                tracker_command_read_valid,
    input  bucket_row_t                         tracker_command_read_data,
    output logic                                command_cache_invalidate_valid,
    output record_t                             command_cache_invalidate_record,
    input  logic                                cache_command_invalidate_ready,
    input  logic                                cache_command_invalidate_done,
    output gen_t                                command_ingress_generation,
    output filter_map_t                         command_ingress_map,
    input  filter_map_t                         ingress_command_map_active,
    output counter_steps_t                      command_counts,
    output causes_t                             command_causes,

    // Observed by the bound checkers
    output logic       command_top_descriptor_taken,
    output logic [7:0] command_top_opcode,
    output logic       command_top_rebuilding
);

  localparam int DRAIN_BITS = $clog2(FRONT_DRAIN_CYCLES + 1);
  localparam logic [DRAIN_BITS-1:0] DRAIN_LAST = DRAIN_BITS'(FRONT_DRAIN_CYCLES - 1);
  localparam logic [7:0] CLASS_COUNT = 8'(CLASSES);
  localparam logic [15:0] EXTENSION_COUNT = 16'(EXTENSION_ROWS);
  localparam logic [SLOTS-1:0] SLOT_FIRST = SLOTS'(1);
  localparam int CLASS_SELECT_BITS = $clog2(CLASSES);

  typedef enum logic [3:0] {
    EXECUTE_IDLE,
    EXECUTE_CHECK,
    EXECUTE_DECIDE,
    EXECUTE_READ,
    EXECUTE_READ_WAIT,
    EXECUTE_ROW_CHECK,
    EXECUTE_INVALIDATE,
    EXECUTE_INVALIDATE_WAIT,
    EXECUTE_WRITE,
    EXECUTE_FILTER,
    EXECUTE_PUBLISH,
    EXECUTE_MAP_WAIT,
    EXECUTE_DRAIN,
    EXECUTE_DONE,
    EXECUTE_FAIL,
    EXECUTE_STOPPED
  } execute_state_e;

  execute_state_e execute_state_q;
  logic           run_enable;

  assign run_enable = regs_config.engine_enable && init_done;

  // ==========================================================================
  // Descriptor fetch
  // ==========================================================================

  logic               fetch_engine_valid;
  descriptor_t        fetch_engine_descriptor;
  logic               engine_fetch_pop;
  logic               engine_fetch_flush;
  logic        [15:0] engine_fetch_index;
  logic               executing;
  logic        [15:0] consumer_q;

  assign executing = (execute_state_q != EXECUTE_IDLE) && (execute_state_q != EXECUTE_FAIL)
                  && (execute_state_q != EXECUTE_STOPPED);

  // Nothing is taken in the cycle of a key flush, because the buffer still
  // holds hashes of the old key. Fetching starts again behind the
  // descriptor in execution, which keeps its hashes.
  assign engine_fetch_pop = (execute_state_q == EXECUTE_IDLE) && run_enable && fetch_engine_valid
                         && !regs_command_key_flush;
  assign engine_fetch_flush = (execute_state_q == EXECUTE_FAIL) || regs_command_key_flush;
  assign engine_fetch_index = consumer_q + 16'(executing);

  dmsn_command_fetch u_fetch (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .engine_fetch_enable      (run_enable && execute_state_q != EXECUTE_STOPPED),
      .engine_fetch_flush       (engine_fetch_flush),
      .engine_fetch_index       (engine_fetch_index),
      .regs_fetch_key           (regs_command_key),
      .regs_fetch_ring_base     (regs_config.ring_base),
      .regs_fetch_ring_size_log2(regs_config.ring_size_log2),
      .regs_fetch_ring_producer (regs_config.ring_producer),
      .command_axi_valid        (command_axi_valid),
      .command_axi_addr         (command_axi_addr),
      .command_axi_len          (command_axi_len),
      .axi_command_ready        (axi_command_ready),
      .axi_command_valid        (axi_command_valid),
      .axi_command_data         (axi_command_data),
      .axi_command_last         (axi_command_last),
      .axi_command_error        (axi_command_error),
      .fetch_engine_valid       (fetch_engine_valid),
      .fetch_engine_descriptor  (fetch_engine_descriptor),
      .engine_fetch_pop         (engine_fetch_pop)
  );

  // ==========================================================================
  // Descriptor in execution
  // ==========================================================================

  descriptor_t                         descriptor_q;
  opcode_e                             opcode;
  logic                                commit;
  logic                                nocase;
  logic                                new_row;
  logic                                row_unlink;
  logic                                family_b;
  class_t                              class_index;
  logic        [CLASS_SELECT_BITS-1:0] class_select;
  logic                                home_row;
  logic                                home_head;
  logic                                row_named;
  logic                                head_named;

  always_ff @(posedge clk) begin
    if (engine_fetch_pop) begin
      descriptor_q <= fetch_engine_descriptor;
    end
  end

  assign opcode       = opcode_e'(descriptor_q.fields.opcode[2:0]);
  assign commit       = descriptor_q.fields.flags[FLAG_COMMIT];
  assign nocase       = descriptor_q.fields.flags[FLAG_NOCASE];
  assign new_row      = descriptor_q.fields.flags[FLAG_NEW_ROW];
  assign row_unlink   = descriptor_q.fields.flags[FLAG_ROW_UNLINK];
  assign family_b     = descriptor_q.fields.flags[FLAG_FAMILY];
  assign class_index  = descriptor_q.fields.class_index[CLASS_BITS-1:0];
  assign class_select = class_index[CLASS_SELECT_BITS-1:0];
  assign home_row     = (descriptor_q.fields.row == ROW_NONE);
  assign home_head    = (descriptor_q.fields.head == ROW_NONE);
  assign row_named    = home_row || (descriptor_q.fields.row < EXTENSION_COUNT);
  assign head_named   = home_head || (descriptor_q.fields.head < EXTENSION_COUNT);

  // ==========================================================================
  // Engine registers
  // ==========================================================================

  gen_t           current_gen_q;
  filter_map_t    map_q;
  filter_t        spare_q;
  filter_t        swap_old_q;
  logic           rebuilding_q;
  class_t         rebuild_class_q;
  command_error_e error_q;
  command_error_e error_code_q;

  // ==========================================================================
  // Checks, generation compared in halves
  // ==========================================================================

  logic           opcode_bad_q;
  logic           flags_bad_q;
  logic           class_bad_q;
  logic           row_bad_q;
  logic           rebuild_bad_q;
  logic           gen_high_above_q;
  logic           gen_high_equal_q;
  logic           gen_low_above_q;
  logic           gen_all_ones_q;
  logic           gen_refused;
  logic           uses_class;
  logic           links_rows;
  logic           row_used;

  assign uses_class = (opcode == OP_ADD) || (opcode == OP_UNLINK) || (opcode == OP_REBUILD)
                   || (opcode == OP_INSERT) || (opcode == OP_SWAP);
  assign links_rows = (opcode == OP_ADD && new_row) || (opcode == OP_UNLINK && row_unlink);

  always_ff @(posedge clk) begin
    if (execute_state_q == EXECUTE_CHECK) begin
      opcode_bad_q <= (descriptor_q.fields.opcode > 8'(OP_SWAP));
      flags_bad_q      <= ((descriptor_q.fields.flags & ~FLAGS_KNOWN) != '0)
                       || (new_row && (opcode != OP_ADD || home_row))
                       || (row_unlink && (opcode != OP_UNLINK || home_row))
                       || (family_b && opcode != OP_REBUILD);
      class_bad_q <= uses_class && (descriptor_q.fields.class_index >= CLASS_COUNT);
      row_bad_q        <= (opcode == OP_ADD || opcode == OP_UNLINK)
                       && (!row_named
                           || (links_rows && (!head_named || (row_used == (opcode == OP_ADD)))));
      rebuild_bad_q    <= ((opcode == OP_REBUILD) && rebuilding_q)
                       || ((opcode == OP_INSERT || opcode == OP_SWAP)
                           && !(rebuilding_q && rebuild_class_q == class_index));
      gen_high_above_q <= descriptor_q.fields.generation[63:32] > current_gen_q[63:32];
      gen_high_equal_q <= descriptor_q.fields.generation[63:32] == current_gen_q[63:32];
      gen_low_above_q <= descriptor_q.fields.generation[31:0] > current_gen_q[31:0];
      gen_all_ones_q <= &descriptor_q.fields.generation;
    end
  end

  assign gen_refused = commit && (gen_all_ones_q
                                  || !(gen_high_above_q || (gen_high_equal_q && gen_low_above_q)));

  // First fault in the order of the failure codes
  command_error_e field_error;

  always_comb begin
    if (descriptor_q.fields.read_error) begin
      field_error = ERR_RING_READ;
    end else if (opcode_bad_q) begin
      field_error = ERR_OPCODE;
    end else if (flags_bad_q) begin
      field_error = ERR_FLAGS;
    end else if (gen_refused) begin
      field_error = ERR_GENERATION;
    end else if (class_bad_q) begin
      field_error = ERR_CLASS;
    end else if (row_bad_q) begin
      field_error = ERR_ROW;
    end else if (rebuild_bad_q) begin
      field_error = ERR_REBUILD;
    end else begin
      field_error = ERR_NONE;
    end
  end

  // ==========================================================================
  // Extension rows in use
  // ==========================================================================

  // A row number beyond the build fails ROW on its range, so the truncated
  // number only has to stay inside the array. An ADD that fails on a set has
  // linked its new row, so the row is marked in use as on completion.
  logic rows_write;

  assign rows_write = links_rows && ((execute_state_q == EXECUTE_DONE)
                                     || ((execute_state_q == EXECUTE_FAIL)
                                         && (error_code_q == ERR_PARITY)));

  dmsn_command_rows u_rows (
      .clk               (clk),
      .rst_n             (rst_n),
      .engine_rows_row   (descriptor_q.fields.row[EXTENSION_BITS-1:0]),
      .rows_engine_in_use(row_used),
      .engine_rows_write (rows_write),
      .engine_rows_linked(opcode == OP_ADD)
  );

  // ==========================================================================
  // Row reads
  // ==========================================================================

  row_t        read_row_q;
  logic        read_second_q;
  bucket_row_t first_row_q;
  logic        second_next_valid_q;
  row_t        second_next_q;
  row_t        target_row;

  // Home row, or the named extension row
  assign target_row = home_row ? row_t'(descriptor_q.bucket) : descriptor_q.row_index;

  always_ff @(posedge clk) begin
    if (execute_state_q == EXECUTE_READ_WAIT && tracker_command_read_valid) begin
      if (read_second_q) begin
        second_next_valid_q <= tracker_command_read_data.next_valid;
        second_next_q       <= tracker_command_read_data.next;
      end else begin
        first_row_q <= tracker_command_read_data;
      end
    end
  end

  // ==========================================================================
  // Row update
  // ==========================================================================

  logic           [SLOTS-1:0] slot_free;
  logic           [SLOTS-1:0] slot_match;
  logic           [SLOTS-1:0] free_pick;
  logic           [SLOTS-1:0] match_pick;
  bucket_slot_t               new_slot;
  logic                       link_agrees;
  row_t                       expected_link;
  command_error_e             row_error;
  bucket_row_t                update_row;
  row_t                       update_index;
  bucket_row_t                chain_row;
  logic                       chain_write;

  assign new_slot = '{
          valid: 1'b1,
          nocase: nocase,
          fp: nocase ? descriptor_q.fp_folded : descriptor_q.fp_exact,
          record: descriptor_q.fields.record
      };

  // Lowest free slot and lowest slot holding the record
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_free[s] = !first_row_q.slot[s].valid;
      slot_match[s] = first_row_q.slot[s].valid
                   && (first_row_q.slot[s].record == descriptor_q.fields.record);
    end
    free_pick  = '0;
    match_pick = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_free[s]) begin
        free_pick = SLOT_FIRST << s;
      end
      if (slot_match[s]) begin
        match_pick = SLOT_FIRST << s;
      end
    end
  end

  // The link that the head or predecessor row must hold
  always_comb begin
    if (opcode == OP_UNLINK) begin
      expected_link = descriptor_q.row_index;
      link_agrees   = first_row_q.next_valid && (first_row_q.next == expected_link);
    end else begin
      expected_link = descriptor_q.head_index;
      link_agrees   = home_head ? !first_row_q.next_valid
                                : first_row_q.next_valid && (first_row_q.next == expected_link);
    end
  end

  always_comb begin
    row_error    = ERR_NONE;
    update_row   = first_row_q;
    update_index = target_row;
    chain_row    = '0;
    chain_write  = 1'b0;
    if (opcode == OP_ADD) begin
      if (new_row && !home_row) begin
        // New extension row first, then the home row points at it
        if (!link_agrees) begin
          row_error = ERR_HEAD;
        end
        chain_write           = 1'b1;
        chain_row.next_valid  = first_row_q.next_valid;
        chain_row.next        = first_row_q.next;
        chain_row.slot[0]     = new_slot;
        update_row.next_valid = 1'b1;
        update_row.next       = descriptor_q.row_index;
        update_index          = row_t'(descriptor_q.bucket);
      end else begin
        if (slot_free == '0) begin
          row_error = ERR_FULL;
        end
        for (int s = 0; s < SLOTS; s++) begin
          if (free_pick[s]) begin
            update_row.slot[s] = new_slot;
          end
        end
      end
    end else if (row_unlink) begin
      // Predecessor takes the removed row's link
      if (!link_agrees) begin
        row_error = ERR_HEAD;
      end
      update_row.next_valid = second_next_valid_q;
      update_row.next       = second_next_q;
      update_index          = home_head ? row_t'(descriptor_q.bucket) : descriptor_q.head_index;
    end else begin
      if (slot_match == '0) begin
        row_error = ERR_NOT_FOUND;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (match_pick[s]) begin
          update_row.slot[s] = '0;
        end
      end
    end
  end

  // Writes in order: an optional chain row, then the linking row
  logic        write_chain_q;
  bucket_row_t write_first_data_q;
  row_t        write_first_row_q;
  bucket_row_t write_last_data_q;
  row_t        write_last_row_q;
  logic        tracker_accept;

  always_ff @(posedge clk) begin
    if (execute_state_q == EXECUTE_ROW_CHECK) begin
      write_first_data_q <= chain_write ? chain_row : update_row;
      write_first_row_q  <= chain_write ? descriptor_q.row_index : update_index;
      write_last_data_q  <= update_row;
      write_last_row_q   <= update_index;
    end else if (execute_state_q == EXECUTE_WRITE && tracker_accept) begin
      write_first_data_q <= write_last_data_q;
      write_first_row_q  <= write_last_row_q;
    end
  end

  assign tracker_accept = command_tracker_valid && tracker_command_ready;

  always_comb begin
    command_tracker_valid = (execute_state_q == EXECUTE_READ) || (execute_state_q == EXECUTE_WRITE);
    command_tracker_request = '0;
    if (execute_state_q == EXECUTE_WRITE) begin
      command_tracker_request.write = 1'b1;
      command_tracker_request.row   = write_first_row_q;
      command_tracker_request.data  = write_first_data_q;
    end else begin
      command_tracker_request.row = read_row_q;
    end
  end

  // ==========================================================================
  // Cache invalidation and filter writes
  // ==========================================================================

  logic                  filter_start;
  logic                  filter_done;
  logic                  filter_failed;
  logic [DRAIN_BITS-1:0] drain_count_q;

  assign command_cache_invalidate_valid  = (execute_state_q == EXECUTE_INVALIDATE);
  assign command_cache_invalidate_record = descriptor_q.fields.record;

  dmsn_command_filter u_filter (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .engine_filter_map          (map_q),
      .engine_filter_spare        (spare_q),
      .engine_filter_rebuilding   (rebuilding_q),
      .engine_filter_rebuild_class(rebuild_class_q),
      .engine_filter_take         (engine_fetch_pop),
      .engine_filter_take_opcode  (fetch_engine_descriptor.fields.opcode),
      .engine_filter_take_class   (fetch_engine_descriptor.fields.class_index[CLASS_BITS-1:0]),
      .engine_filter_executing    (executing),
      .engine_filter_opcode       (descriptor_q.fields.opcode),
      .engine_filter_class        (class_index),
      .engine_filter_start        (filter_start),
      .engine_filter_family       (family_b),
      .engine_filter_index        (descriptor_q.filter_index),
      .filter_engine_done         (filter_done),
      .filter_engine_failed       (filter_failed),
      .command_bloom_write_valid  (command_bloom_write_valid),
      .command_bloom_write        (command_bloom_write),
      .bloom_command_write_ready  (bloom_command_write_ready),
      .bloom_command_set_done     (bloom_command_set_done),
      .bloom_command_set_failed   (bloom_command_set_failed),
      .bloom_command_family       (bloom_command_family),
      .bloom_command_holds        (bloom_command_holds),
      .command_regs_key_claim     (command_regs_key_claim)
  );

  // The sequence starts with the step that ends in the filter state, so the
  // first write is offered in the first cycle there
  assign filter_start = ((execute_state_q == EXECUTE_DECIDE) && (field_error == ERR_NONE)
                         && (opcode == OP_INSERT || opcode == OP_REBUILD))
                     || ((execute_state_q == EXECUTE_WRITE) && tracker_accept && !write_chain_q
                         && (opcode == OP_ADD))
                     || ((execute_state_q == EXECUTE_DRAIN) && (drain_count_q == DRAIN_LAST));

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic map_reached;

  assign map_reached = (ingress_command_map_active == map_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      execute_state_q <= EXECUTE_IDLE;
      read_second_q   <= 1'b0;
      read_row_q      <= '0;
      write_chain_q   <= 1'b0;
      drain_count_q   <= '0;
      error_code_q    <= ERR_NONE;
      error_q         <= ERR_NONE;
      consumer_q      <= '0;
      current_gen_q   <= '0;
      rebuilding_q    <= 1'b0;
      rebuild_class_q <= '0;
      spare_q         <= filter_t'(CLASSES);
      swap_old_q      <= '0;
      for (int c = 0; c < CLASSES; c++) begin
        map_q[c] <= filter_t'(c);
      end
    end else begin
      case (execute_state_q)
        EXECUTE_IDLE: begin
          if (engine_fetch_pop) begin
            execute_state_q <= EXECUTE_CHECK;
          end
        end

        EXECUTE_CHECK: begin
          execute_state_q <= EXECUTE_DECIDE;
        end

        EXECUTE_DECIDE: begin
          read_second_q <= 1'b0;
          if (field_error != ERR_NONE) begin
            error_code_q    <= field_error;
            execute_state_q <= EXECUTE_FAIL;
          end else begin
            case (opcode)
              OP_ADD: begin
                read_row_q <= (new_row && !home_row) ? row_t'(descriptor_q.bucket) : target_row;
                execute_state_q <= EXECUTE_READ;
              end
              OP_DELETE: begin
                execute_state_q <= EXECUTE_INVALIDATE;
              end
              OP_UNLINK: begin
                if (row_unlink) begin
                  read_row_q <= home_head ? row_t'(descriptor_q.bucket) : descriptor_q.head_index;
                end else begin
                  read_row_q <= target_row;
                end
                execute_state_q <= EXECUTE_READ;
              end
              OP_REBUILD: begin
                execute_state_q <= EXECUTE_FILTER;
              end
              OP_INSERT: begin
                execute_state_q <= EXECUTE_FILTER;
              end
              OP_SWAP: begin
                execute_state_q <= EXECUTE_PUBLISH;
              end
              OP_NOP: begin
                execute_state_q <= EXECUTE_DONE;
              end
              default: begin
                execute_state_q <= EXECUTE_DONE;
              end
            endcase
          end
        end

        EXECUTE_READ: begin
          if (tracker_accept) begin
            execute_state_q <= EXECUTE_READ_WAIT;
          end
        end

        EXECUTE_READ_WAIT: begin
          if (tracker_command_read_valid) begin
            if (opcode == OP_UNLINK && row_unlink && !read_second_q) begin
              read_second_q   <= 1'b1;
              read_row_q      <= descriptor_q.row_index;
              execute_state_q <= EXECUTE_READ;
            end else begin
              execute_state_q <= EXECUTE_ROW_CHECK;
            end
          end
        end

        EXECUTE_ROW_CHECK: begin
          write_chain_q <= chain_write;
          if (row_error != ERR_NONE) begin
            error_code_q    <= row_error;
            execute_state_q <= EXECUTE_FAIL;
          end else if (opcode == OP_ADD) begin
            execute_state_q <= EXECUTE_INVALIDATE;
          end else begin
            execute_state_q <= EXECUTE_WRITE;
          end
        end

        // Done may come with the handshake itself
        EXECUTE_INVALIDATE: begin
          if (cache_command_invalidate_ready) begin
            if (cache_command_invalidate_done) begin
              execute_state_q <= (opcode == OP_ADD) ? EXECUTE_WRITE : EXECUTE_DONE;
            end else begin
              execute_state_q <= EXECUTE_INVALIDATE_WAIT;
            end
          end
        end

        EXECUTE_INVALIDATE_WAIT: begin
          if (cache_command_invalidate_done) begin
            execute_state_q <= (opcode == OP_ADD) ? EXECUTE_WRITE : EXECUTE_DONE;
          end
        end

        EXECUTE_WRITE: begin
          if (tracker_accept) begin
            write_chain_q <= 1'b0;
            if (!write_chain_q) begin
              if (opcode == OP_ADD) begin
                execute_state_q <= EXECUTE_FILTER;
              end else begin
                execute_state_q <= EXECUTE_DONE;
              end
            end
          end
        end

        // A set refused on parity fails the descriptor after its effects
        EXECUTE_FILTER: begin
          if (filter_done && filter_failed) begin
            error_code_q    <= ERR_PARITY;
            execute_state_q <= EXECUTE_FAIL;
          end else if (filter_done) begin
            if (opcode == OP_REBUILD) begin
              rebuilding_q    <= 1'b1;
              rebuild_class_q <= class_index;
            end
            execute_state_q <= EXECUTE_DONE;
          end
        end

        EXECUTE_PUBLISH: begin
          map_q[class_select] <= spare_q;
          swap_old_q          <= map_q[class_select];
          execute_state_q     <= EXECUTE_MAP_WAIT;
        end

        EXECUTE_MAP_WAIT: begin
          drain_count_q <= '0;
          if (map_reached) begin
            execute_state_q <= EXECUTE_DRAIN;
          end
        end

        EXECUTE_DRAIN: begin
          drain_count_q <= drain_count_q + 1'b1;
          if (drain_count_q == DRAIN_LAST) begin
            spare_q         <= swap_old_q;
            rebuilding_q    <= 1'b0;
            execute_state_q <= EXECUTE_FILTER;
          end
        end

        EXECUTE_DONE: begin
          consumer_q <= consumer_q + 1'b1;
          if (commit) begin
            current_gen_q <= descriptor_q.fields.generation;
          end
          execute_state_q <= EXECUTE_IDLE;
        end

        EXECUTE_FAIL: begin
          error_q         <= error_code_q;
          execute_state_q <= EXECUTE_STOPPED;
        end

        EXECUTE_STOPPED: begin
          if (regs_command_restart) begin
            error_q         <= ERR_NONE;
            execute_state_q <= EXECUTE_IDLE;
          end
        end

        default: begin
          execute_state_q <= EXECUTE_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Status, counts and causes
  // ==========================================================================

  engine_state_e engine_state;

  always_comb begin
    if (execute_state_q == EXECUTE_FAIL || execute_state_q == EXECUTE_STOPPED) begin
      engine_state = ENGINE_STOPPED;
    end else if (execute_state_q == EXECUTE_PUBLISH || execute_state_q == EXECUTE_MAP_WAIT
                 || execute_state_q == EXECUTE_DRAIN) begin
      engine_state = ENGINE_WAITING;
    end else if (execute_state_q != EXECUTE_IDLE
                 || (run_enable && regs_config.ring_producer != consumer_q)) begin
      engine_state = ENGINE_RUNNING;
    end else begin
      engine_state = ENGINE_IDLE;
    end
  end

  // The code is shown from the failing cycle on, so STATUS never reads
  // stopped without it
  command_error_e status_error;

  assign status_error = (execute_state_q == EXECUTE_FAIL) ? error_code_q : error_q;

  assign command_regs_status = '{
          state: engine_state,
          error: status_error,
          ring_consumer: consumer_q,
          current_gen: current_gen_q,
          map: map_q
      };

  assign command_ingress_generation = current_gen_q;
  assign command_ingress_map = map_q;

  always_comb begin
    command_counts = '0;
    command_counts[COUNT_DESCRIPTORS_DONE] = COUNT_STEP_BITS'(execute_state_q == EXECUTE_DONE);
    command_counts[COUNT_DESCRIPTORS_FAILED] = COUNT_STEP_BITS'(execute_state_q == EXECUTE_FAIL);
    command_causes = '0;
    command_causes[CAUSE_DESCRIPTOR_FAILED] = (execute_state_q == EXECUTE_FAIL);
  end

  // Checker observation
  assign command_top_descriptor_taken = engine_fetch_pop;
  assign command_top_opcode           = descriptor_q.fields.opcode;
  assign command_top_rebuilding       = rebuilding_q;

endmodule
