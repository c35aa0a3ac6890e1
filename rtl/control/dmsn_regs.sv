// ============================================================================
// dmsn_regs.sv : AXI4-Lite register file, its port and read-back
// ============================================================================

module dmsn_regs
  import dmsn_pkg::*;
  import dmsn_regs_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic               [AXIL_ADDR_BITS-1:0] s_axil_awaddr,
    input  logic               [               2:0] s_axil_awprot,
    input  logic                                    s_axil_awvalid,
    output logic                                    s_axil_awready,
    input  logic               [AXIL_DATA_BITS-1:0] s_axil_wdata,
    input  logic               [               3:0] s_axil_wstrb,
    input  logic                                    s_axil_wvalid,
    output logic                                    s_axil_wready,
    output logic               [               1:0] s_axil_bresp,
    output logic                                    s_axil_bvalid,
    input  logic                                    s_axil_bready,
    input  logic               [AXIL_ADDR_BITS-1:0] s_axil_araddr,
    input  logic               [               2:0] s_axil_arprot,
    input  logic                                    s_axil_arvalid,
    output logic                                    s_axil_arready,
    output logic               [AXIL_DATA_BITS-1:0] s_axil_rdata,
    output logic               [               1:0] s_axil_rresp,
    output logic                                    s_axil_rvalid,
    input  logic                                    s_axil_rready,
    input  logic                                    init_done,
    output config_t                                 regs_config,
    output logic                                    regs_command_restart,
    input  engine_status_t                          command_regs_status,
    output key_banks_t                              regs_key,
    output logic                                    regs_command_key_flush,
    input  bank_flags_t                             command_regs_key_claim,
    input  filter_flags_t                           bloom_regs_family,
    input  filter_flags_t                           bloom_regs_holds,
    input  gen_t                                    release_regs_oldest_gen,
    input  reassembly_status_t                      reassembly_regs_status,
    input  counter_steps_t                          counts,
    input  causes_t                                 causes,
    input  parity_event_t                           bloom_regs_parity_event,
    input  parity_event_t                           cache_regs_parity_event,
    input  cache_retired_t                          cache_regs_retired,
    output logic                                    irq
);

  if (int'(COUNTERS) > 2 * BANK_COUNTERS
      || int'(ADDRESS_COUNTERS) + 8 * BANK_COUNTERS != int'(ADDRESS_KEYS)
      || int'(ADDRESS_KEYS) + 8 * BANK_COUNTERS != int'(ADDRESS_COUNTERS_HIGH))
  begin : g_counter_check
    $error("counters must fit the two banks beside the key banks");
  end

  // ==========================================================================
  // Write channels, address and data taken independently
  // ==========================================================================

  logic                       awready_q;
  logic                       wready_q;
  logic                       address_held_q;
  logic                       data_held_q;
  logic  [AXIL_ADDR_BITS-1:0] write_address_q;
  word_t                      write_data_q;
  logic  [               3:0] write_strobe_q;
  logic                       bvalid_q;
  logic  [               1:0] bresp_q;
  logic                       write_fire;
  logic                       address_held_next;
  logic                       data_held_next;
  logic                       write_known;
  logic                       key_write_refused;

  assign write_fire = address_held_q && data_held_q && !bvalid_q;

  always_comb begin
    address_held_next = address_held_q;
    if (s_axil_awvalid && awready_q) begin
      address_held_next = 1'b1;
    end else if (write_fire) begin
      address_held_next = 1'b0;
    end
    data_held_next = data_held_q;
    if (s_axil_wvalid && wready_q) begin
      data_held_next = 1'b1;
    end else if (write_fire) begin
      data_held_next = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready_q      <= 1'b0;
      wready_q       <= 1'b0;
      address_held_q <= 1'b0;
      data_held_q    <= 1'b0;
      bvalid_q       <= 1'b0;
      bresp_q        <= RESP_OKAY;
    end else begin
      address_held_q <= address_held_next;
      data_held_q    <= data_held_next;
      awready_q      <= !address_held_next;
      wready_q       <= !data_held_next;
      if (write_fire) begin
        bvalid_q <= 1'b1;
        bresp_q  <= (write_known && !key_write_refused) ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  // Byte lanes come from the strobes, so the low address bits are dropped
  always_ff @(posedge clk) begin
    if (s_axil_awvalid && awready_q) begin
      write_address_q <= {s_axil_awaddr[AXIL_ADDR_BITS-1:2], 2'b00};
    end
    if (s_axil_wvalid && wready_q) begin
      write_data_q   <= s_axil_wdata;
      write_strobe_q <= s_axil_wstrb;
    end
  end

  assign s_axil_awready = awready_q;
  assign s_axil_wready  = wready_q;
  assign s_axil_bvalid  = bvalid_q;
  assign s_axil_bresp   = bresp_q;

  // ==========================================================================
  // Write decode
  // ==========================================================================

  logic                write_counter;
  logic                write_key;
  logic [FAMILIES-1:0] bank_in_use;

  assign write_counter = counter_address(write_address_q[AXIL_ADDR_BITS-1:3]);
  assign write_key = write_address_q[AXIL_ADDR_BITS-1:8] == ADDRESS_KEYS[AXIL_ADDR_BITS-1:8];

  // Policing registers
  logic                       police_write_hit;
  logic                       police_read_hit;
  word_t                      police_read_value;
  group_mask_t                police_enable;
  police_rate_t  [GROUPS-1:0] police_rate;
  police_burst_t [GROUPS-1:0] police_burst;

  always_comb begin
    write_known = 1'b1;
    case (write_address_q)
      ADDRESS_ID, ADDRESS_BUILD, ADDRESS_CTRL, ADDRESS_STATUS, ADDRESS_INT_STATUS,
      ADDRESS_INT_ENABLE, ADDRESS_TABLE_BASE_LO, ADDRESS_TABLE_BASE_HI, ADDRESS_RING_BASE_LO,
      ADDRESS_RING_BASE_HI, ADDRESS_RING_SIZE, ADDRESS_RING_PRODUCER, ADDRESS_RING_CONSUMER,
      ADDRESS_CHAIN_LIMIT, ADDRESS_DRAIN_GEN_LO, ADDRESS_DRAIN_GEN_HI, ADDRESS_CUR_GEN_LO,
      ADDRESS_CUR_GEN_HI, ADDRESS_OLDEST_GEN_LO, ADDRESS_OLDEST_GEN_HI, ADDRESS_FILTER_MAP,
      ADDRESS_SNAPSHOT, ADDRESS_VERSION, ADDRESS_KEY_STATUS, ADDRESS_HOLD_WINDOW,
      ADDRESS_HOLD_LIMIT, ADDRESS_REASSEMBLY_STATUS, ADDRESS_PARITY_LOG, ADDRESS_TABLE_BASE1_LO,
      ADDRESS_TABLE_BASE1_HI, ADDRESS_CACHE_RETIRED:
      write_known = 1'b1;
      default: write_known = write_counter || write_key || police_write_hit;
    endcase
  end

  // ==========================================================================
  // Stored registers
  // ==========================================================================

  word_t                          ctrl_q;
  logic                           snapshot_q;
  causes_t                        int_enable_q;
  logic    [   AXI_ADDR_BITS-1:0] table_base_q;
  logic    [   AXI_ADDR_BITS-1:0] table_base1;
  logic    [   AXI_ADDR_BITS-1:0] ring_base_q;
  logic    [                 4:0] ring_size_q;
  logic    [                15:0] ring_producer_q;
  logic    [                 7:0] chain_limit_q;
  gen_t                           drain_gen_q;
  logic    [HOLD_WINDOW_BITS-1:0] hold_window_q;
  word_t                          hold_limit_q;

  dmsn_regs_config u_config (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (init_done),
      .write_fire          (write_fire),
      .write_address_q     (write_address_q),
      .write_data_q        (write_data_q),
      .write_strobe_q      (write_strobe_q),
      .police_enable       (police_enable),
      .police_rate         (police_rate),
      .police_burst        (police_burst),
      .regs_config         (regs_config),
      .regs_command_restart(regs_command_restart),
      .ctrl_q              (ctrl_q),
      .snapshot_q          (snapshot_q),
      .int_enable_q        (int_enable_q),
      .table_base_q        (table_base_q),
      .table_base1         (table_base1),
      .ring_base_q         (ring_base_q),
      .ring_size_q         (ring_size_q),
      .ring_producer_q     (ring_producer_q),
      .chain_limit_q       (chain_limit_q),
      .drain_gen_q         (drain_gen_q),
      .hold_window_q       (hold_window_q),
      .hold_limit_q        (hold_limit_q)
  );

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  causes_t int_status_q;

  dmsn_regs_interrupts u_interrupts (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .causes                 (causes),
      .release_regs_oldest_gen(release_regs_oldest_gen),
      .drain_gen_q            (drain_gen_q),
      .int_enable_q           (int_enable_q),
      .write_fire             (write_fire),
      .write_address_q        (write_address_q),
      .write_data_q           (write_data_q),
      .write_strobe_q         (write_strobe_q),
      .int_status_q           (int_status_q),
      .irq                    (irq)
  );

  // ==========================================================================
  // Parity log
  // ==========================================================================

  localparam int PARITY_KIND_LSB = 16;
  localparam int PARITY_ARRAY_LSB = 18;
  localparam int PARITY_OVERFLOW = 30;
  localparam int PARITY_VALID = 31;
  localparam int PARITY_VALID_LANE = 3;

  parity_event_t parity_log_q;
  logic          parity_overflow_q;
  parity_event_t parity_event;
  logic          parity_event_both;
  logic          parity_log_clear;
  word_t         parity_log_word;

  // The cache event is kept when both units report in one cycle
  assign parity_event = cache_regs_parity_event.valid ? cache_regs_parity_event
                                                      : bloom_regs_parity_event;
  assign parity_event_both = bloom_regs_parity_event.valid && cache_regs_parity_event.valid;
  assign parity_log_clear = write_fire && (write_address_q == ADDRESS_PARITY_LOG)
                         && write_strobe_q[PARITY_VALID_LANE] && write_data_q[PARITY_VALID];

  // A cleared log reads 0 as after reset. An event in the cycle of the
  // clearing write is logged against an empty log, so it sets OVERFLOW only
  // when the other unit reports with it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_log_q      <= '0;
      parity_overflow_q <= 1'b0;
    end else if (parity_event.valid) begin
      parity_log_q      <= parity_event;
      parity_overflow_q <= parity_event_both || (parity_log_q.valid && !parity_log_clear);
    end else if (parity_log_clear) begin
      parity_log_q      <= '0;
      parity_overflow_q <= 1'b0;
    end
  end

  always_comb begin
    parity_log_word = '0;
    parity_log_word[0+:PARITY_LOCATION_BITS] = parity_log_q.location;
    parity_log_word[PARITY_KIND_LSB+:$bits(parity_kind_e)] = parity_log_q.kind;
    parity_log_word[PARITY_ARRAY_LSB+:$bits(parity_array_e)] = parity_log_q.array;
    parity_log_word[PARITY_OVERFLOW] = parity_overflow_q;
    parity_log_word[PARITY_VALID] = parity_log_q.valid;
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [int'(COUNTERS)-1:0][GEN_BITS-1:0] counters_regs_snapshot;

  dmsn_regs_counters u_counters (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .counts                (counts),
      .regs_counters_snapshot(snapshot_q),
      .counters_regs_snapshot(counters_regs_snapshot)
  );

  // ==========================================================================
  // Read channel
  // ==========================================================================

  logic                                arready_q;
  logic                                read_held_q;
  logic           [AXIL_ADDR_BITS-1:0] read_address_q;
  logic                                rvalid_q;
  word_t                               rdata_q;
  logic           [               1:0] rresp_q;
  logic                                read_fire;
  logic                                read_held_next;
  word_t                               read_value;
  logic                                read_known;
  word_t                               current_gen_high_q;
  word_t                               oldest_gen_high_q;
  word_t                               filter_map_word;
  word_t                               status_word;
  word_t                               key_status_word;
  word_t                               reassembly_status_word;
  counter_index_t                      counter_index;
  cache_retired_t                      cache_retired_q;
  logic                                read_counter;
  logic                                read_key;

  assign read_fire = read_held_q && !rvalid_q;
  assign read_counter = counter_address(read_address_q[AXIL_ADDR_BITS-1:3]);
  assign counter_index = {read_address_q[9], read_address_q[7:3]};
  assign read_key = read_address_q[AXIL_ADDR_BITS-1:8] == ADDRESS_KEYS[AXIL_ADDR_BITS-1:8];

  always_comb begin
    read_held_next = read_held_q;
    if (s_axil_arvalid && arready_q) begin
      read_held_next = 1'b1;
    end else if (read_fire) begin
      read_held_next = 1'b0;
    end
  end

  always_comb begin
    filter_map_word = '0;
    for (int c = 0; c < CLASSES; c++) begin
      filter_map_word[4*c+:4] = 4'(command_regs_status.map[c]);
    end
    status_word = {
      24'd0, 4'(command_regs_status.error), 2'(command_regs_status.state), 1'b0, init_done
    };
    key_status_word = '0;
    key_status_word[KEY_STATUS_IN_USE+:FAMILIES] = bank_in_use;
    key_status_word[KEY_STATUS_FAMILY+:FILTERS] = bloom_regs_family;
    key_status_word[KEY_STATUS_HOLDS+:FILTERS] = bloom_regs_holds;
  end

  always_comb begin
    read_known = 1'b1;
    read_value = '0;
    case (read_address_q)
      ADDRESS_ID:                read_value = ID_VALUE;
      ADDRESS_BUILD:             read_value = BUILD_VALUE;
      ADDRESS_CTRL:              read_value = ctrl_q;
      ADDRESS_STATUS:            read_value = status_word;
      ADDRESS_INT_STATUS:        read_value = word_t'(int_status_q);
      ADDRESS_INT_ENABLE:        read_value = word_t'(int_enable_q);
      ADDRESS_TABLE_BASE_LO:     read_value = table_base_q[31:0];
      ADDRESS_TABLE_BASE_HI:     read_value = table_base_q[63:32];
      ADDRESS_RING_BASE_LO:      read_value = ring_base_q[31:0];
      ADDRESS_RING_BASE_HI:      read_value = ring_base_q[63:32];
      ADDRESS_RING_SIZE:         read_value = word_t'(ring_size_q);
      ADDRESS_RING_PRODUCER:     read_value = word_t'(ring_producer_q);
      ADDRESS_RING_CONSUMER:     read_value = word_t'(command_regs_status.ring_consumer);
      ADDRESS_CHAIN_LIMIT:       read_value = word_t'(chain_limit_q);
      ADDRESS_DRAIN_GEN_LO:      read_value = drain_gen_q[31:0];
      ADDRESS_DRAIN_GEN_HI:      read_value = drain_gen_q[63:32];
      ADDRESS_CUR_GEN_LO:        read_value = command_regs_status.current_gen[31:0];
      ADDRESS_CUR_GEN_HI:        read_value = current_gen_high_q;
      ADDRESS_OLDEST_GEN_LO:     read_value = release_regs_oldest_gen[31:0];
      ADDRESS_OLDEST_GEN_HI:     read_value = oldest_gen_high_q;
      ADDRESS_FILTER_MAP:        read_value = filter_map_word;
      ADDRESS_SNAPSHOT:          read_value = '0;
      ADDRESS_VERSION:           read_value = VERSION_VALUE;
      ADDRESS_KEY_STATUS:        read_value = key_status_word;
      ADDRESS_HOLD_WINDOW:       read_value = word_t'(hold_window_q);
      ADDRESS_HOLD_LIMIT:        read_value = hold_limit_q;
      ADDRESS_REASSEMBLY_STATUS: read_value = reassembly_status_word;
      ADDRESS_PARITY_LOG:        read_value = parity_log_word;
      ADDRESS_TABLE_BASE1_LO:    read_value = table_base1[31:0];
      ADDRESS_TABLE_BASE1_HI:    read_value = table_base1[63:32];
      ADDRESS_CACHE_RETIRED:     read_value = word_t'(cache_retired_q);
      default: begin
        read_known = read_counter || read_key;
        read_value = police_read_value;
        // Key words read as zero, so only a counter address takes the bank
        for (int n = 0; n < COUNTERS; n++) begin
          if (read_counter && int'(counter_index) == n) begin
            read_value = read_address_q[2] ? counters_regs_snapshot[n][63:32]
                                           : counters_regs_snapshot[n][31:0];
          end
        end
        if (police_read_hit) begin
          read_known = 1'b1;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready_q          <= 1'b0;
      read_held_q        <= 1'b0;
      rvalid_q           <= 1'b0;
      rresp_q            <= RESP_OKAY;
      current_gen_high_q <= '0;
      oldest_gen_high_q  <= '0;
    end else begin
      read_held_q <= read_held_next;
      arready_q   <= !read_held_next;
      if (read_fire) begin
        rvalid_q <= 1'b1;
        rresp_q  <= read_known ? RESP_OKAY : RESP_SLVERR;
        // A low-word read holds the high word for the read that follows
        if (read_address_q == ADDRESS_CUR_GEN_LO) begin
          current_gen_high_q <= command_regs_status.current_gen[63:32];
        end
        if (read_address_q == ADDRESS_OLDEST_GEN_LO) begin
          oldest_gen_high_q <= release_regs_oldest_gen[63:32];
        end
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && arready_q) begin
      read_address_q <= {s_axil_araddr[AXIL_ADDR_BITS-1:2], 2'b00};
    end
    if (read_fire) begin
      rdata_q <= read_value;
    end
  end

  assign s_axil_arready = arready_q;
  assign s_axil_rvalid  = rvalid_q;
  assign s_axil_rdata   = rdata_q;
  assign s_axil_rresp   = rresp_q;

  // ==========================================================================
  // Policing registers
  // ==========================================================================

  dmsn_regs_police u_police (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_police_write        (write_fire),
      .regs_police_write_address(write_address_q),
      .regs_police_write_data   (write_data_q),
      .regs_police_write_strobe (write_strobe_q),
      .regs_police_read_address (read_address_q),
      .police_regs_write_hit    (police_write_hit),
      .police_regs_read_hit     (police_read_hit),
      .police_regs_read_value   (police_read_value),
      .police_regs_enable       (police_enable),
      .police_regs_rate         (police_rate),
      .police_regs_burst        (police_burst)
  );

  // ==========================================================================
  // Key banks
  // ==========================================================================

  dmsn_regs_keys u_keys (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .write_fire            (write_fire),
      .write_key             (write_key),
      .write_address_q       (write_address_q),
      .write_data_q          (write_data_q),
      .write_strobe_q        (write_strobe_q),
      .command_regs_key_claim(command_regs_key_claim),
      .bloom_regs_family     (bloom_regs_family),
      .bloom_regs_holds      (bloom_regs_holds),
      .regs_key              (regs_key),
      .regs_command_key_flush(regs_command_key_flush),
      .bank_in_use           (bank_in_use),
      .key_write_refused     (key_write_refused)
  );

  // ==========================================================================
  // Reassembly status and retired ways
  // ==========================================================================

  localparam int REASSEMBLY_LINES_LSB = 0;
  localparam int REASSEMBLY_DESCRIPTORS_LSB = 16;
  localparam int REASSEMBLY_ENTRIES_LSB = 25;

  if (HELD_LINE_BITS + 1 > REASSEMBLY_DESCRIPTORS_LSB - REASSEMBLY_LINES_LSB
      || DESCRIPTOR_BITS + 1 > REASSEMBLY_ENTRIES_LSB - REASSEMBLY_DESCRIPTORS_LSB
      || HOLE_BITS + 1 > AXIL_DATA_BITS - REASSEMBLY_ENTRIES_LSB) begin : g_status_check
    $error("reassembly status counts must fit REASSEMBLY_STATUS");
  end

  reassembly_status_t reassembly_status_q;

  // Registered here to keep the front end and the cache off the read mux path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reassembly_status_q <= '0;
      cache_retired_q     <= '0;
    end else begin
      reassembly_status_q <= reassembly_regs_status;
      cache_retired_q     <= cache_regs_retired;
    end
  end

  always_comb begin
    reassembly_status_word = '0;
    reassembly_status_word[REASSEMBLY_LINES_LSB+:HELD_LINE_BITS+1] = reassembly_status_q.lines;
    reassembly_status_word[REASSEMBLY_DESCRIPTORS_LSB+:DESCRIPTOR_BITS+1] =
        reassembly_status_q.descriptors;
    reassembly_status_word[REASSEMBLY_ENTRIES_LSB+:HOLE_BITS+1] = reassembly_status_q.entries;
  end

endmodule
