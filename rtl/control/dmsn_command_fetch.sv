// ============================================================================
// dmsn_command_fetch.sv : descriptor ring prefetch
// ============================================================================

module dmsn_command_fetch
  import dmsn_pkg::*;
  import dmsn_command_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            engine_fetch_enable,
    input  logic                            engine_fetch_flush,
    input  logic        [             15:0] engine_fetch_index,
    input  key_banks_t                      regs_fetch_key,
    input  logic        [AXI_ADDR_BITS-1:0] regs_fetch_ring_base,
    input  logic        [              4:0] regs_fetch_ring_size_log2,
    input  logic        [             15:0] regs_fetch_ring_producer,
    output logic                            command_axi_valid,
    output logic        [AXI_ADDR_BITS-1:0] command_axi_addr,
    output logic        [              7:0] command_axi_len,
    input  logic                            axi_command_ready,
    input  logic                            axi_command_valid,
    input  logic        [AXI_DATA_BITS-1:0] axi_command_data,
    input  logic                            axi_command_last,
    input  logic                            axi_command_error,
    output logic                            fetch_engine_valid,
    output descriptor_t                     fetch_engine_descriptor,
    input  logic                            engine_fetch_pop
);

  localparam int COUNT_BITS = $clog2(PREFETCH_DEPTH + 1);
  localparam int OUTSTANDING_BITS = $clog2(2 * PREFETCH_DEPTH + 1);
  localparam int POINTER_BITS = $clog2(PREFETCH_DEPTH);
  localparam int BURST_LIMIT = PREFETCH_DEPTH;
  localparam logic [COUNT_BITS-1:0] DEPTH_COUNT = COUNT_BITS'(PREFETCH_DEPTH);
  localparam logic [COUNT_BITS-1:0] BURST_COUNT = COUNT_BITS'(BURST_LIMIT);
  localparam logic [15:0] BURST_INDEXES = 16'(BURST_LIMIT);
  localparam logic [15:0] BURST_SPAN = 16'(BURST_LIMIT - 1);
  localparam logic [5:0] BURST_PAGE_SPAN = 6'(BURST_LIMIT - 1);

  typedef enum logic [1:0] {
    PLAN_IDLE,
    PLAN_LIMIT,
    PLAN_ADDRESS,
    PLAN_REQUEST
  } plan_state_e;

  // ==========================================================================
  // Request planning
  // ==========================================================================

  plan_state_e                        plan_state_q;
  logic        [                15:0] fetch_index_q;
  logic        [      COUNT_BITS-1:0] reserved_q;
  logic        [OUTSTANDING_BITS-1:0] outstanding_q;
  logic                               discard_q;

  logic        [                15:0] ring_mask;
  logic        [                15:0] ring_left;
  logic        [                15:0] available;
  logic        [                 5:0] page_slot;
  logic                               plan_start;

  logic        [      COUNT_BITS-1:0] available_limit_q;
  logic        [      COUNT_BITS-1:0] ring_limit_q;
  logic        [      COUNT_BITS-1:0] page_limit_q;
  logic        [                15:0] slot_q;
  logic        [      COUNT_BITS-1:0] credit_limit;
  logic        [      COUNT_BITS-1:0] burst_count;
  logic        [      COUNT_BITS-1:0] burst_count_q;
  logic        [                31:0] address_low_q;
  logic                               address_carry_q;
  logic        [   AXI_ADDR_BITS-1:0] request_address_q;
  logic                               request_accepted;

  assign ring_mask = (regs_fetch_ring_size_log2 >= 5'd16) ? 16'hffff
                   : ~(16'hffff << regs_fetch_ring_size_log2);
  assign ring_left = ~fetch_index_q & ring_mask;
  assign available = regs_fetch_ring_producer - fetch_index_q;
  assign page_slot = regs_fetch_ring_base[11:6] + (fetch_index_q[5:0] & ring_mask[5:0]);
  assign plan_start = engine_fetch_enable && !engine_fetch_flush && !discard_q
                   && (available != '0) && (reserved_q < DEPTH_COUNT);

  // Limits, each saturated at one burst. A burst stops at the ring's end and
  // at a 4 KB page, which AXI bursts must not cross.
  always_ff @(posedge clk) begin
    if (plan_state_q == PLAN_IDLE) begin
      available_limit_q <= (available >= BURST_INDEXES) ? BURST_COUNT : COUNT_BITS'(available);
      ring_limit_q <= (ring_left >= BURST_SPAN) ? BURST_COUNT : COUNT_BITS'(ring_left) + 1'b1;
      page_limit_q <= (~page_slot >= BURST_PAGE_SPAN) ? BURST_COUNT
                                                      : COUNT_BITS'(~page_slot) + 1'b1;
      slot_q <= fetch_index_q & ring_mask;
    end
  end

  always_comb begin
    credit_limit = DEPTH_COUNT - reserved_q;
    burst_count  = available_limit_q;
    if (ring_limit_q < burst_count) begin
      burst_count = ring_limit_q;
    end
    if (page_limit_q < burst_count) begin
      burst_count = page_limit_q;
    end
    if (credit_limit < burst_count) begin
      burst_count = credit_limit;
    end
  end

  // Address, low word then high word
  always_ff @(posedge clk) begin
    if (plan_state_q == PLAN_LIMIT) begin
      burst_count_q <= burst_count;
      {address_carry_q, address_low_q} <= {1'b0, regs_fetch_ring_base[31:0]}
                                        + {11'd0, slot_q, 6'd0};
    end
    if (plan_state_q == PLAN_ADDRESS) begin
      request_address_q <= {
        regs_fetch_ring_base[AXI_ADDR_BITS-1:32] + (AXI_ADDR_BITS - 32)'(address_carry_q),
        address_low_q
      };
    end
  end

  assign request_accepted = (plan_state_q == PLAN_REQUEST) && axi_command_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_state_q <= PLAN_IDLE;
    end else begin
      case (plan_state_q)
        PLAN_IDLE: begin
          if (plan_start) begin
            plan_state_q <= PLAN_LIMIT;
          end
        end
        PLAN_LIMIT: begin
          plan_state_q <= (engine_fetch_enable && !engine_fetch_flush) ? PLAN_ADDRESS : PLAN_IDLE;
        end
        PLAN_ADDRESS: begin
          plan_state_q <= (engine_fetch_enable && !engine_fetch_flush) ? PLAN_REQUEST : PLAN_IDLE;
        end
        PLAN_REQUEST: begin
          if (axi_command_ready) begin
            plan_state_q <= PLAN_IDLE;
          end
        end
        default: begin
          plan_state_q <= PLAN_IDLE;
        end
      endcase
    end
  end

  assign command_axi_valid = (plan_state_q == PLAN_REQUEST);
  assign command_axi_addr  = request_address_q;
  assign command_axi_len   = 8'(2 * burst_count_q - 1);

  // ==========================================================================
  // Credits and discard after a flush
  // ==========================================================================

  // Every requested descriptor holds a buffer entry until it is popped, so
  // returning beats never wait. After a flush the beats still owed by earlier
  // bursts are dropped, and no new burst starts until they are all back.

  logic                        beat_take;
  logic                        beat_drop;
  logic [OUTSTANDING_BITS-1:0] outstanding_next;
  logic                        counted_request;

  assign beat_drop = axi_command_valid && (discard_q || engine_fetch_flush);
  assign beat_take = axi_command_valid && !beat_drop;
  assign counted_request = request_accepted && !discard_q && !engine_fetch_flush;

  always_comb begin
    outstanding_next = outstanding_q;
    if (request_accepted) begin
      outstanding_next = outstanding_next + OUTSTANDING_BITS'(2 * burst_count_q);
    end
    if (axi_command_valid) begin
      outstanding_next = outstanding_next - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_index_q <= '0;
      reserved_q    <= '0;
      outstanding_q <= '0;
      discard_q     <= 1'b0;
    end else begin
      outstanding_q <= outstanding_next;
      discard_q <= (discard_q || engine_fetch_flush)
                && ((outstanding_next != '0) || (plan_state_q == PLAN_REQUEST && !axi_command_ready));
      if (engine_fetch_flush) begin
        fetch_index_q <= engine_fetch_index;
        reserved_q    <= '0;
      end else begin
        if (counted_request) begin
          fetch_index_q <= fetch_index_q + 16'(burst_count_q);
        end
        reserved_q <= reserved_q + (counted_request ? burst_count_q : '0)
                    - COUNT_BITS'(engine_fetch_pop);
      end
    end
  end

  // ==========================================================================
  // Beat assembly
  // ==========================================================================

  logic                                     second_beat_q;
  descriptor_fields_t                       first_fields_q;
  descriptor_fields_t                       beat_fields;
  descriptor_fields_t                       hash_fields;
  byte_t              [      KEY_BYTES-1:0] hash_key;
  byte_t              [AXI_DATA_BITS/8-1:0] beat_bytes;

  always_comb begin
    for (int i = 0; i < AXI_DATA_BITS / 8; i++) begin
      beat_bytes[i] = axi_command_data[8*i+:8];
    end
  end

  always_comb begin
    beat_fields.read_error  = axi_command_error;
    beat_fields.opcode      = beat_bytes[FIELD_OPCODE];
    beat_fields.flags       = beat_bytes[FIELD_FLAGS];
    beat_fields.class_index = beat_bytes[FIELD_CLASS];
    beat_fields.record      = {beat_bytes[FIELD_RECORD+1], beat_bytes[FIELD_RECORD]};
    beat_fields.row         = {beat_bytes[FIELD_ROW+1], beat_bytes[FIELD_ROW]};
    beat_fields.head        = {beat_bytes[FIELD_HEAD+1], beat_bytes[FIELD_HEAD]};
    for (int i = 0; i < 8; i++) begin
      beat_fields.generation[8*i+:8] = beat_bytes[FIELD_GENERATION+i];
    end

    hash_fields = first_fields_q;
    hash_fields.read_error = first_fields_q.read_error || axi_command_error;

    // Key byte d is descriptor byte 63 - d, the second beat's byte 31 - d
    for (int d = 0; d < KEY_BYTES; d++) begin
      hash_key[d] = beat_bytes[AXI_DATA_BITS/8-1-d];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_beat_q <= 1'b0;
    end else if (engine_fetch_flush) begin
      second_beat_q <= 1'b0;
    end else if (beat_take) begin
      second_beat_q <= !second_beat_q && !axi_command_last;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take && !second_beat_q) begin
      first_fields_q <= beat_fields;
    end
  end

  // ==========================================================================
  // Hash and prefetch buffer
  // ==========================================================================

  logic        hash_buffer_valid;
  descriptor_t hash_buffer_descriptor;

  dmsn_command_hash u_hash (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .flush                 (engine_fetch_flush),
      .regs_hash_key         (regs_fetch_key),
      .fetch_hash_valid      (beat_take && second_beat_q),
      .fetch_hash_fields     (hash_fields),
      .fetch_hash_key        (hash_key),
      .hash_buffer_valid     (hash_buffer_valid),
      .hash_buffer_descriptor(hash_buffer_descriptor)
  );

  descriptor_t                    buffer_q       [PREFETCH_DEPTH];
  logic        [POINTER_BITS-1:0] buffer_write_q;
  logic        [POINTER_BITS-1:0] buffer_read_q;
  logic        [  COUNT_BITS-1:0] buffer_count_q;
  logic                           buffer_push;
  logic                           buffer_pop;

  assign buffer_push = hash_buffer_valid && !engine_fetch_flush;
  assign buffer_pop  = engine_fetch_pop && (buffer_count_q != '0);

  always_ff @(posedge clk) begin
    if (buffer_push) begin
      buffer_q[buffer_write_q] <= hash_buffer_descriptor;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_write_q <= '0;
      buffer_read_q  <= '0;
      buffer_count_q <= '0;
    end else if (engine_fetch_flush) begin
      buffer_write_q <= '0;
      buffer_read_q  <= '0;
      buffer_count_q <= '0;
    end else begin
      if (buffer_push) begin
        buffer_write_q <= buffer_write_q + 1'b1;
      end
      if (buffer_pop) begin
        buffer_read_q <= buffer_read_q + 1'b1;
      end
      buffer_count_q <= buffer_count_q + COUNT_BITS'(buffer_push) - COUNT_BITS'(buffer_pop);
    end
  end

  assign fetch_engine_valid      = (buffer_count_q != '0);
  assign fetch_engine_descriptor = buffer_q[buffer_read_q];

endmodule
