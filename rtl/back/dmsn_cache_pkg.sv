// ============================================================================
// dmsn_cache_pkg.sv : record cache widths, types and placement
// ============================================================================

package dmsn_cache_pkg;
  import dmsn_pkg::*;

  localparam int SET_BITS = $clog2(CACHE_SETS);
  localparam int WAY_BITS = $clog2(CACHE_WAYS);
  localparam int LINE_TAG_BITS = RECORD_BITS - SET_BITS;
  localparam int CACHE_INDEX_BITS = $clog2(CACHE_RECORDS);
  localparam int KEPT_BEATS = RECORD_KEPT_BYTES * 8 / AXI_DATA_BITS;
  localparam int CHANNEL_BITS = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int FILL_SLOTS = CHANNELS * FILLS;
  localparam int FILL_SLOT_BITS = $clog2(FILL_SLOTS);
  // Two waiting entries a fill, but at most 32 beyond one a fill, so that
  // the large build's pool stays within the largest flop array synthesis
  // builds (160 entries of 49 bits)
  localparam int WAITS_WANTED = 2 * FILL_SLOTS;
  localparam int WAITS_FLOPS = FILL_SLOTS + 32;
  localparam int WAITS = (WAITS_WANTED < WAITS_FLOPS) ? WAITS_WANTED : WAITS_FLOPS;
  localparam int WAIT_BITS = $clog2(WAITS);
  localparam int WAIT_COUNT_BITS = $clog2(WAITS + 1);
  localparam int FILL_COUNT_BITS = $clog2(FILLS + 1);
  localparam int PARK_COUNT_BITS = $clog2(CHANNEL_WAITS + 1);
  localparam int DATA_BITS = $bits(record_data_t);
  localparam int DATA_WORDS = DATA_BITS / CACHE_PARITY_WORD_BITS;
  localparam int STORED_BITS = DATA_BITS + DATA_WORDS;
  localparam int REPAIRS = 8;
  localparam int REPAIR_COUNT_BITS = $clog2(REPAIRS + 1);


  typedef logic [SET_BITS-1:0] set_t;
  typedef logic [WAY_BITS-1:0] way_t;
  typedef logic [LINE_TAG_BITS-1:0] line_tag_t;
  typedef logic [CHANNEL_BITS-1:0] channel_t;
  typedef logic [FILL_SLOT_BITS-1:0] fill_slot_t;
  typedef logic [WAIT_BITS-1:0] wait_t;
  typedef logic [FILL_COUNT_BITS-1:0] fill_count_t;
  typedef logic [PARK_COUNT_BITS-1:0] park_count_t;
  typedef logic [2:0] lru_t;
  typedef logic [DATA_WORDS-1:0] word_flags_t;

  typedef enum logic [1:0] {
    OP_NONE       = 2'd0,
    OP_LOOKUP     = 2'd1,
    OP_INVALIDATE = 2'd2,
    OP_REPLAY     = 2'd3
  } op_e;

  // ==========================================================================
  // Record placement
  // ==========================================================================

  // Two channels interleave records by bit 0, which the set index skips and
  // the tag keeps
  localparam int SET_LOW = (CHANNELS > 1) ? 1 : 0;

  function automatic fill_slot_t slot_of(input channel_t channel, input fill_id_t fill);
    return fill_slot_t'({channel, fill});
  endfunction

  // ==========================================================================
  // Tree pseudo-LRU
  // ==========================================================================

  // Bit 0 picks the half holding the victim, bits 1 and 2 the way in it
  function automatic lru_t lru_touch(input lru_t state, input way_t way);
    lru_t next;
    next = state;
    next[0] = !way[1];
    if (way[1]) begin
      next[2] = !way[0];
    end else begin
      next[1] = !way[0];
    end
    return next;
  endfunction

  function automatic way_t lru_victim(input lru_t state);
    return state[0] ? {1'b1, state[2]} : {1'b0, state[1]};
  endfunction

endpackage
