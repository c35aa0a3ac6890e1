// ============================================================================
// dmsn_regs.sv : AXI4-Lite register file, counters and interrupt
// ============================================================================

module dmsn_regs
  import dmsn_pkg::*;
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

  typedef logic [AXIL_DATA_BITS-1:0] word_t;

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_ID = 12'h000;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_BUILD = 12'h004;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_CTRL = 12'h008;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_STATUS = 12'h00c;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_INT_STATUS = 12'h010;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_INT_ENABLE = 12'h014;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_TABLE_BASE_LO = 12'h018;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_TABLE_BASE_HI = 12'h01c;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_RING_BASE_LO = 12'h020;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_RING_BASE_HI = 12'h024;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_RING_SIZE = 12'h028;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_RING_PRODUCER = 12'h02c;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_RING_CONSUMER = 12'h030;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_CHAIN_LIMIT = 12'h034;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_DRAIN_GEN_LO = 12'h038;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_DRAIN_GEN_HI = 12'h03c;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_CUR_GEN_LO = 12'h040;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_CUR_GEN_HI = 12'h044;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_OLDEST_GEN_LO = 12'h048;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_OLDEST_GEN_HI = 12'h04c;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_FILTER_MAP = 12'h050;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_SNAPSHOT = 12'h054;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_VERSION = 12'h058;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_KEY_STATUS = 12'h05c;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_HOLD_WINDOW = 12'h060;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_HOLD_LIMIT = 12'h064;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_REASSEMBLY_STATUS = 12'h068;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_PARITY_LOG = 12'h06c;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_TABLE_BASE1_LO = 12'h070;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_TABLE_BASE1_HI = 12'h074;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_CACHE_RETIRED = 12'h078;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_COUNTERS = 12'h100;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_KEYS = 12'h200;
  localparam logic [AXIL_ADDR_BITS-1:0] ADDRESS_COUNTERS_HIGH = 12'h300;

  localparam word_t ID_VALUE = 32'h444d534e;
  localparam word_t BUILD_VALUE = {16'(TRACKER_ENTRIES), 4'd0, 4'(CLASSES), 8'(BEAT_BYTES)};
  localparam word_t VERSION_VALUE = {16'd0, RELEASE_MAJOR, RELEASE_MINOR};

  // Counters 0 to 31 sit at 0x100 and the rest at 0x300, either side of the
  // key banks, so address bit 9 extends the index taken from bits 7:3
  localparam int BANK_COUNTERS = 32;
  localparam int COUNTER_INDEX_BITS = 6;
  localparam logic [COUNTER_INDEX_BITS:0] COUNTER_LIMIT = (COUNTER_INDEX_BITS + 1)'(COUNTERS);

  typedef logic [COUNTER_INDEX_BITS-1:0] counter_index_t;

  if (int'(COUNTERS) > 2 * BANK_COUNTERS
      || int'(ADDRESS_COUNTERS) + 8 * BANK_COUNTERS != int'(ADDRESS_KEYS)
      || int'(ADDRESS_KEYS) + 8 * BANK_COUNTERS != int'(ADDRESS_COUNTERS_HIGH))
  begin : g_counter_check
    $error("counters must fit the two banks beside the key banks");
  end

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam int CTRL_SCAN_ENABLE = 0;
  localparam int CTRL_FIRST_MATCH = 1;
  localparam int CTRL_ENGINE_ENABLE = 2;
  localparam int CTRL_ENGINE_RESTART = 3;
  localparam int CTRL_REASSEMBLY = 4;
  localparam int CTRL_SCRUB_ENABLE = 5;
  localparam word_t CTRL_WRITABLE = 32'h37;
  localparam word_t CTRL_RESET = 32'h21;

  localparam int HOLD_WINDOW_BITS = 31;
  localparam logic [HOLD_WINDOW_BITS-1:0] HOLD_WINDOW_RESET = 31'h0000_ffff;
  localparam word_t HOLD_LIMIT_RESET = 32'd4096;

  localparam int KEY_STATUS_IN_USE = 0;
  localparam int KEY_STATUS_FAMILY = 4;
  localparam int KEY_STATUS_HOLDS = 16;

  // Key word address: bank in bit 7, distance in 6:3, upper triangle in 2
  localparam int KEY_BANK_BIT = 7;
  localparam int KEY_DISTANCE_LSB = 3;
  localparam int KEY_UPPER_BIT = 2;

  function automatic word_t merge(input word_t old_value, input word_t data,
                                  input logic [3:0] strobe);
    word_t result;
    for (int i = 0; i < 4; i++) begin
      result[8*i+:8] = strobe[i] ? data[8*i+:8] : old_value[8*i+:8];
    end
    return result;
  endfunction

  function automatic logic counter_address(input logic [AXIL_ADDR_BITS-1:3] address);
    return (address[AXIL_ADDR_BITS-1:10] == '0) && address[8]
        && ({1'b0, address[9], address[7:3]} < COUNTER_LIMIT);
  endfunction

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
  // Stored registers
  // ==========================================================================

  word_t                          ctrl_q;
  logic                           scrub_enable_q;
  logic                           restart_q;
  logic                           snapshot_q;
  causes_t                        int_status_q;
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
  causes_t                        causes_q;
  causes_t                        status_clear;
  logic                           drain_reached_q;
  word_t                          write_merged;
  logic                           write_counter;
  logic                           write_key;
  logic                           write_key_bank;
  logic    [        FAMILIES-1:0] bank_in_use;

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

  // Merged write value for the addressed register
  always_comb begin
    case (write_address_q)
      ADDRESS_CTRL: write_merged = merge(ctrl_q, write_data_q, write_strobe_q);
      ADDRESS_INT_ENABLE: write_merged = merge(word_t'(int_enable_q), write_data_q, write_strobe_q);
      ADDRESS_TABLE_BASE_LO: write_merged = merge(table_base_q[31:0], write_data_q, write_strobe_q);
      ADDRESS_TABLE_BASE_HI:
      write_merged = merge(table_base_q[63:32], write_data_q, write_strobe_q);
      ADDRESS_RING_BASE_LO: write_merged = merge(ring_base_q[31:0], write_data_q, write_strobe_q);
      ADDRESS_RING_BASE_HI: write_merged = merge(ring_base_q[63:32], write_data_q, write_strobe_q);
      ADDRESS_RING_SIZE: write_merged = merge(word_t'(ring_size_q), write_data_q, write_strobe_q);
      ADDRESS_RING_PRODUCER:
      write_merged = merge(word_t'(ring_producer_q), write_data_q, write_strobe_q);
      ADDRESS_CHAIN_LIMIT:
      write_merged = merge(word_t'(chain_limit_q), write_data_q, write_strobe_q);
      ADDRESS_DRAIN_GEN_LO: write_merged = merge(drain_gen_q[31:0], write_data_q, write_strobe_q);
      ADDRESS_DRAIN_GEN_HI: write_merged = merge(drain_gen_q[63:32], write_data_q, write_strobe_q);
      ADDRESS_HOLD_WINDOW:
      write_merged = merge(word_t'(hold_window_q), write_data_q, write_strobe_q);
      ADDRESS_HOLD_LIMIT: write_merged = merge(hold_limit_q, write_data_q, write_strobe_q);
      ADDRESS_TABLE_BASE1_LO:
      write_merged = merge(table_base1[31:0], write_data_q, write_strobe_q);
      ADDRESS_TABLE_BASE1_HI:
      write_merged = merge(table_base1[63:32], write_data_q, write_strobe_q);
      default: write_merged = merge('0, write_data_q, write_strobe_q);
    endcase
  end

  // W1C clears only the bytes written
  assign status_clear = (write_fire && write_address_q == ADDRESS_INT_STATUS) ? causes_t'(merge(
      '0, write_data_q, write_strobe_q
  )) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q          <= CTRL_RESET;
      restart_q       <= 1'b0;
      snapshot_q      <= 1'b0;
      int_enable_q    <= '0;
      table_base_q    <= '0;
      ring_base_q     <= '0;
      ring_size_q     <= '0;
      ring_producer_q <= '0;
      chain_limit_q   <= 8'd4;
      drain_gen_q     <= '1;
      hold_window_q   <= HOLD_WINDOW_RESET;
      hold_limit_q    <= HOLD_LIMIT_RESET;
    end else begin
      restart_q  <= 1'b0;
      snapshot_q <= 1'b0;
      if (write_fire) begin
        case (write_address_q)
          ADDRESS_CTRL: begin
            ctrl_q    <= write_merged & CTRL_WRITABLE;
            restart_q <= write_merged[CTRL_ENGINE_RESTART] && write_strobe_q[0];
          end
          ADDRESS_INT_ENABLE:    int_enable_q <= causes_t'(write_merged);
          ADDRESS_TABLE_BASE_LO: table_base_q[31:0] <= write_merged;
          ADDRESS_TABLE_BASE_HI: table_base_q[63:32] <= write_merged;
          ADDRESS_RING_BASE_LO:  ring_base_q[31:0] <= write_merged;
          ADDRESS_RING_BASE_HI:  ring_base_q[63:32] <= write_merged;
          ADDRESS_RING_SIZE:     ring_size_q <= write_merged[4:0];
          ADDRESS_RING_PRODUCER: ring_producer_q <= write_merged[15:0];
          ADDRESS_CHAIN_LIMIT:   chain_limit_q <= write_merged[7:0];
          ADDRESS_DRAIN_GEN_LO:  drain_gen_q[31:0] <= write_merged;
          ADDRESS_DRAIN_GEN_HI:  drain_gen_q[63:32] <= write_merged;
          ADDRESS_SNAPSHOT:      snapshot_q <= write_merged[0] && write_strobe_q[0];
          ADDRESS_HOLD_WINDOW:   hold_window_q <= write_merged[HOLD_WINDOW_BITS-1:0];
          ADDRESS_HOLD_LIMIT:    hold_limit_q <= write_merged;
          default:               ;
        endcase
      end
    end
  end

  // The second channel's base exists in two-channel builds only, and reads
  // zero and ignores writes in the others
  if (CHANNELS > 1) begin : g_table_base1
    logic [AXI_ADDR_BITS-1:0] table_base1_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_base1_q <= '0;
      end else if (write_fire && write_address_q == ADDRESS_TABLE_BASE1_LO) begin
        table_base1_q[31:0] <= write_merged;
      end else if (write_fire && write_address_q == ADDRESS_TABLE_BASE1_HI) begin
        table_base1_q[63:32] <= write_merged;
      end
    end

    assign table_base1 = table_base1_q;
  end else begin : g_one_channel
    assign table_base1 = '0;
  end

  assign regs_config = '{
          scan_enable: ctrl_q[CTRL_SCAN_ENABLE],
          first_match_mode: ctrl_q[CTRL_FIRST_MATCH],
          engine_enable: ctrl_q[CTRL_ENGINE_ENABLE],
          table_base: table_base_q,
          table_base1: table_base1,
          ring_base: ring_base_q,
          ring_size_log2: ring_size_q,
          ring_producer: ring_producer_q,
          chain_limit: chain_limit_q,
          drain_gen: drain_gen_q,
          reassembly_enable: ctrl_q[CTRL_REASSEMBLY],
          hold_window: {1'b0, hold_window_q},
          hold_limit: hold_limit_q,
          scrub_enable: scrub_enable_q,
          police_enable: police_enable,
          police_rate: police_rate,
          police_burst: police_burst
      };

  // The units end their own sweeps before INIT_DONE, and a CTRL write made
  // during the sweep takes effect when it ends, so the scrubs wait for it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_enable_q <= 1'b0;
    end else begin
      scrub_enable_q <= ctrl_q[CTRL_SCRUB_ENABLE] && init_done;
    end
  end

  assign regs_command_restart = restart_q;

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  logic oldest_high_above_q;
  logic oldest_high_equal_q;
  logic oldest_low_reached_q;

  // Drain compare in halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_high_above_q  <= 1'b0;
      oldest_high_equal_q  <= 1'b0;
      oldest_low_reached_q <= 1'b0;
      drain_reached_q      <= 1'b0;
      causes_q             <= '0;
      int_status_q         <= '0;
      irq                  <= 1'b0;
    end else begin
      oldest_high_above_q <= release_regs_oldest_gen[63:32] > drain_gen_q[63:32];
      oldest_high_equal_q <= release_regs_oldest_gen[63:32] == drain_gen_q[63:32];
      oldest_low_reached_q <= release_regs_oldest_gen[31:0] >= drain_gen_q[31:0];
      drain_reached_q <= oldest_high_above_q || (oldest_high_equal_q && oldest_low_reached_q);
      causes_q <= causes;
      int_status_q         <= (int_status_q & ~status_clear) | causes_q
                            | (causes_t'(drain_reached_q) << CAUSE_DRAIN_REACHED);
      irq <= |(int_status_q & int_enable_q);
    end
  end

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

  logic                       arready_q;
  logic                       read_held_q;
  logic  [AXIL_ADDR_BITS-1:0] read_address_q;
  logic                       rvalid_q;
  word_t                      rdata_q;
  logic  [               1:0] rresp_q;
  logic                       read_fire;
  logic                       read_held_next;
  word_t                      read_value;
  logic                       read_known;
  word_t                      current_gen_high_q;
  word_t                      oldest_gen_high_q;
  word_t                      filter_map_word;
  word_t                      status_word;
  word_t                      key_status_word;
  word_t                      reassembly_status_word;
  counter_index_t             counter_index;
  cache_retired_t             cache_retired_q;
  logic                       read_counter;
  logic                       read_key;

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

  typedef logic [KEY_TRIANGLE_BITS-1:0] triangle_t;
  typedef triangle_t [FAMILIES-1:0][DISTANCES-1:0] triangles_t;
  typedef logic [$clog2(DISTANCES)-1:0] distance_t;

  localparam key_matrix_t KEY_IDENTITY = key_matrix_t'(64'h8040_2010_0804_0201);

  // K = L U over GF(2), both triangles with a unit diagonal
  function automatic key_matrix_t key_matrix(input triangle_t lower, input triangle_t upper);
    key_matrix_t lower_rows;
    key_matrix_t upper_columns;
    key_matrix_t result;
    lower_rows    = KEY_IDENTITY;
    upper_columns = KEY_IDENTITY;
    for (int r = 1; r < 8; r++) begin
      for (int c = 0; c < r; c++) begin
        lower_rows[r][c]    = lower[r*(r-1)/2+c];
        upper_columns[r][c] = upper[r*(r-1)/2+c];
      end
    end
    for (int r = 0; r < 8; r++) begin
      for (int c = 0; c < 8; c++) begin
        result[r][c] = ^(lower_rows[r] & upper_columns[c]);
      end
    end
    return result;
  endfunction

  triangles_t  key_lower_q;
  triangles_t  key_upper_q;
  key_banks_t  key_q;
  logic        key_flush_q;
  logic        key_write_accept;
  distance_t   write_key_distance;
  logic        write_key_upper;
  triangle_t   write_key_stored;
  triangle_t   write_key_merged;
  triangle_t   key_lower_next;
  triangle_t   key_upper_next;
  key_matrix_t key_matrix_next;

  assign write_key_bank = write_address_q[KEY_BANK_BIT];
  assign write_key_distance = write_address_q[KEY_DISTANCE_LSB+:$bits(distance_t)];
  assign write_key_upper = write_address_q[KEY_UPPER_BIT];

  // A key write to a bank in use is refused
  assign bank_in_use[FAMILY_A] = |(bloom_regs_holds & ~bloom_regs_family)
                              || command_regs_key_claim[FAMILY_A];
  assign bank_in_use[FAMILY_B] = |(bloom_regs_holds & bloom_regs_family)
                              || command_regs_key_claim[FAMILY_B];
  assign key_write_refused = write_key && bank_in_use[write_key_bank];
  assign key_write_accept = write_fire && write_key && !key_write_refused;

  // Strobes merge into the stored triangle, and the matrix is formed from the
  // merged word and the other triangle of the same distance
  always_comb begin
    key_lower_next   = key_lower_q[write_key_bank][write_key_distance];
    key_upper_next   = key_upper_q[write_key_bank][write_key_distance];
    write_key_stored = write_key_upper ? key_upper_next : key_lower_next;
    write_key_merged = triangle_t'(merge(word_t'(write_key_stored), write_data_q, write_strobe_q));
    if (write_key_upper) begin
      key_upper_next = write_key_merged;
    end else begin
      key_lower_next = write_key_merged;
    end
    key_matrix_next = key_matrix(key_lower_next, key_upper_next);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_lower_q <= '0;
      key_upper_q <= '0;
      key_q       <= key_banks_t'({FAMILIES * DISTANCES{KEY_IDENTITY}});
      key_flush_q <= 1'b0;
    end else begin
      key_flush_q <= key_write_accept;
      if (key_write_accept) begin
        key_lower_q[write_key_bank][write_key_distance] <= key_lower_next;
        key_upper_q[write_key_bank][write_key_distance] <= key_upper_next;
        key_q[write_key_bank][write_key_distance]       <= key_matrix_next;
      end
    end
  end

  assign regs_key               = key_q;
  assign regs_command_key_flush = key_flush_q;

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
