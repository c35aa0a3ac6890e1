// ============================================================================
// dmsn_command_filter.sv : filter writes, spare family and bank claims
// ============================================================================

module dmsn_command_filter
  import dmsn_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  filter_map_t                              engine_filter_map,
    input  filter_t                                  engine_filter_spare,
    input  logic                                     engine_filter_rebuilding,
    input  class_t                                   engine_filter_rebuild_class,
    input  logic                                     engine_filter_take,
    input  logic          [         7:0]             engine_filter_take_opcode,
    input  class_t                                   engine_filter_take_class,
    input  logic                                     engine_filter_executing,
    input  logic          [         7:0]             engine_filter_opcode,
    input  class_t                                   engine_filter_class,
    input  logic                                     engine_filter_start,
    input  logic                                     engine_filter_family,
    input  hash_t         [FAMILIES-1:0][HASHES-1:0] engine_filter_index,
    output logic                                     filter_engine_done,
    output logic                                     filter_engine_failed,
    output logic                                     command_bloom_write_valid,
    output filter_write_t                            command_bloom_write,
    input  logic                                     bloom_command_write_ready,
    input  logic                                     bloom_command_set_done,
    input  logic                                     bloom_command_set_failed,
    input  filter_flags_t                            bloom_command_family,
    input  filter_flags_t                            bloom_command_holds,
    output bank_flags_t                              command_regs_key_claim
);

  localparam int CLASS_SELECT_BITS = $clog2(CLASSES);
  localparam int FILTER_CODES = 1 << FILTER_BITS;

  typedef logic [FILTER_CODES-1:0] filter_codes_t;

  typedef enum logic [2:0] {
    SEQUENCE_IDLE,
    SEQUENCE_LIVE,
    SEQUENCE_SPARE,
    SEQUENCE_CLEAR,
    SEQUENCE_EMPTY,
    SEQUENCE_FAMILY,
    SEQUENCE_RETIRE
  } sequence_state_e;

  // ==========================================================================
  // Banks a descriptor would set bits with
  // ==========================================================================

  function automatic bank_flags_t banks_written(input logic [7:0] opcode, input class_t class_index,
                                                input filter_map_t map, input filter_t spare,
                                                input logic rebuilding, input class_t rebuild_class,
                                                input filter_codes_t family);
    bank_flags_t banks;
    filter_t     class_filter;
    banks        = '0;
    class_filter = map[class_index[CLASS_SELECT_BITS-1:0]];
    if (opcode == 8'(OP_ADD)) begin
      banks[family[class_filter]] = 1'b1;
      if (rebuilding && (class_index == rebuild_class)) begin
        banks[family[spare]] = 1'b1;
      end
    end else if (opcode == 8'(OP_INSERT)) begin
      banks[family[spare]] = 1'b1;
    end
    return banks;
  endfunction

  // Flags padded to every filter code, so that no read passes their end
  filter_codes_t family_codes;
  filter_codes_t holds_codes;

  assign family_codes = FILTER_CODES'(bloom_command_family);
  assign holds_codes  = FILTER_CODES'(bloom_command_holds);

  // The descriptor taken this cycle claims its banks at once, so that a key
  // write accepted in the same cycle is refused
  bank_flags_t take_banks;
  bank_flags_t execute_banks;

  always_comb begin
    take_banks = banks_written(
      engine_filter_take_opcode,
      engine_filter_take_class,
      engine_filter_map,
      engine_filter_spare,
      engine_filter_rebuilding,
      engine_filter_rebuild_class,
      family_codes
    );
    execute_banks = banks_written(
      engine_filter_opcode,
      engine_filter_class,
      engine_filter_map,
      engine_filter_spare,
      engine_filter_rebuilding,
      engine_filter_rebuild_class,
      family_codes
    );
    command_regs_key_claim = '0;
    if (engine_filter_take) begin
      command_regs_key_claim |= take_banks;
    end
    if (engine_filter_executing) begin
      command_regs_key_claim |= execute_banks;
    end
  end

  // ==========================================================================
  // Filters and families of the descriptor in execution
  // ==========================================================================

  filter_t live;
  logic    live_family;
  logic    spare_family;
  logic    spare_holds;
  logic    spare_too;

  assign live = engine_filter_map[engine_filter_class[CLASS_SELECT_BITS-1:0]];
  assign live_family = family_codes[live];
  assign spare_family = family_codes[engine_filter_spare];
  assign spare_holds = holds_codes[engine_filter_spare];
  assign spare_too = engine_filter_rebuilding && (engine_filter_class == engine_filter_rebuild_class);

  // ==========================================================================
  // Write sequence
  // ==========================================================================

  // A clear is requested only while its filter holds bits, and SWAP retires
  // an empty filter without one. A sweep of an empty filter would run with
  // holds low, and a REBUILD could then give the filter a family and an
  // INSERT set bits in it ahead of the sweep.

  sequence_state_e sequence_q;
  logic            write_accept;
  logic            sequence_done;

  always_comb begin
    command_bloom_write_valid  = 1'b0;
    command_bloom_write.op     = FILTER_SET;
    command_bloom_write.filter = engine_filter_spare;
    command_bloom_write.family = spare_family;
    command_bloom_write.index  = '0;
    if (sequence_q == SEQUENCE_LIVE) begin
      command_bloom_write_valid  = 1'b1;
      command_bloom_write.filter = live;
      command_bloom_write.family = live_family;
      command_bloom_write.index  = engine_filter_index[live_family];
    end else if (sequence_q == SEQUENCE_SPARE) begin
      command_bloom_write_valid = 1'b1;
      command_bloom_write.index = engine_filter_index[spare_family];
    end else if (sequence_q == SEQUENCE_CLEAR || sequence_q == SEQUENCE_RETIRE) begin
      command_bloom_write_valid = spare_holds;
      command_bloom_write.op    = FILTER_CLEAR;
    end else if (sequence_q == SEQUENCE_FAMILY) begin
      command_bloom_write_valid  = 1'b1;
      command_bloom_write.op     = FILTER_FAMILY;
      command_bloom_write.family = engine_filter_family;
    end
  end

  assign write_accept = command_bloom_write_valid && bloom_command_write_ready;

  always_comb begin
    if (sequence_q == SEQUENCE_LIVE) begin
      sequence_done = write_accept && !spare_too;
    end else if (sequence_q == SEQUENCE_SPARE || sequence_q == SEQUENCE_FAMILY) begin
      sequence_done = write_accept;
    end else if (sequence_q == SEQUENCE_RETIRE) begin
      sequence_done = write_accept || !spare_holds;
    end else begin
      sequence_done = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_q <= SEQUENCE_IDLE;
    end else begin
      case (sequence_q)
        SEQUENCE_IDLE: begin
          // SWAP retires the class's old filter
          if (engine_filter_start) begin
            if (engine_filter_opcode == 8'(OP_ADD)) begin
              sequence_q <= SEQUENCE_LIVE;
            end else if (engine_filter_opcode == 8'(OP_INSERT)) begin
              sequence_q <= SEQUENCE_SPARE;
            end else if (engine_filter_opcode == 8'(OP_REBUILD)) begin
              sequence_q <= SEQUENCE_CLEAR;
            end else begin
              sequence_q <= SEQUENCE_RETIRE;
            end
          end
        end

        SEQUENCE_LIVE: begin
          if (write_accept) begin
            sequence_q <= spare_too ? SEQUENCE_SPARE : SEQUENCE_IDLE;
          end
        end

        SEQUENCE_SPARE: begin
          if (write_accept) begin
            sequence_q <= SEQUENCE_IDLE;
          end
        end

        SEQUENCE_CLEAR: begin
          if (!spare_holds) begin
            sequence_q <= SEQUENCE_FAMILY;
          end else if (write_accept) begin
            sequence_q <= SEQUENCE_EMPTY;
          end
        end

        SEQUENCE_EMPTY: begin
          if (!spare_holds) begin
            sequence_q <= SEQUENCE_FAMILY;
          end
        end

        SEQUENCE_FAMILY: begin
          if (write_accept) begin
            sequence_q <= SEQUENCE_IDLE;
          end
        end

        SEQUENCE_RETIRE: begin
          if (sequence_done) begin
            sequence_q <= SEQUENCE_IDLE;
          end
        end

        default: begin
          sequence_q <= SEQUENCE_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Sets in flight
  // ==========================================================================

  // The filter reports each set exactly two cycles after taking it, so at
  // most two are in flight. The sequence is done once its last write is
  // taken and every set has been reported.
  localparam int SETS_BITS = 2;

  logic                 set_accept;
  logic [SETS_BITS-1:0] sets_pending_q;
  logic [SETS_BITS-1:0] sets_pending_next;
  logic                 set_failed_q;
  logic                 sequence_finished_q;

  assign set_accept = write_accept && (command_bloom_write.op == FILTER_SET);
  assign sets_pending_next = sets_pending_q + SETS_BITS'(set_accept)
                           - SETS_BITS'(bloom_command_set_done);
  assign filter_engine_done = (sequence_done || sequence_finished_q) && (sets_pending_next == '0);
  assign filter_engine_failed = set_failed_q
                             || (bloom_command_set_done && bloom_command_set_failed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sets_pending_q      <= '0;
      set_failed_q        <= 1'b0;
      sequence_finished_q <= 1'b0;
    end else begin
      sets_pending_q <= sets_pending_next;
      if (filter_engine_done) begin
        set_failed_q        <= 1'b0;
        sequence_finished_q <= 1'b0;
      end else begin
        set_failed_q        <= filter_engine_failed;
        sequence_finished_q <= sequence_finished_q || sequence_done;
      end
    end
  end

endmodule
