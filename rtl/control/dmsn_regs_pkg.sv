// ============================================================================
// dmsn_regs_pkg.sv : register map and field helpers of the register file
// ============================================================================

package dmsn_regs_pkg;

  import dmsn_pkg::*;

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

endpackage
