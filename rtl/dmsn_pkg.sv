// ============================================================================
// dmsn_pkg.sv : build parameters, widths and unit interface types
// ============================================================================

package dmsn_pkg;

  // ==========================================================================
  // Build parameter sets
  // ==========================================================================

  typedef struct packed {
    int unsigned beat_bytes;
    int unsigned classes;
    int unsigned segment_bits;
    int unsigned copies;
    int unsigned flows;
    int unsigned buckets;
    int unsigned slots;
    int unsigned extension_rows;
    int unsigned tracker_entries;
    int unsigned reorder_entries;
    int unsigned cache_records;
    int unsigned history_lines;
    int unsigned tags;
    int unsigned largest_packet;
    int unsigned channels;
    int unsigned fills;
    int unsigned channel_waits;
    int unsigned collector_depth;
    int unsigned held_lines;
    int unsigned held_descriptors;
    int unsigned hole_entries;
    int unsigned output_allowance;
  } build_t;

  localparam build_t BUILD_LARGE = '{
      beat_bytes      : 32,
      classes         : 8,
      segment_bits    : 4096,
      copies          : 16,
      flows           : 4096,
      buckets         : 4096,
      slots           : 16,
      extension_rows  : 1024,
      tracker_entries : 128,
      reorder_entries : 512,
      cache_records   : 1024,
      history_lines   : 1024,
      tags            : 512,
      largest_packet  : 9216,
      channels        : 2,
      fills           : 64,
      channel_waits   : 32,
      collector_depth : 64,
      held_lines      : 2048,
      held_descriptors: 256,
      hole_entries    : 64,
      output_allowance: 2
  };

  localparam build_t BUILD_SMALL = '{
      beat_bytes      : 8,
      classes         : 8,
      segment_bits    : 4096,
      copies          : 4,
      flows           : 1024,
      buckets         : 4096,
      slots           : 16,
      extension_rows  : 1024,
      tracker_entries : 32,
      reorder_entries : 128,
      cache_records   : 256,
      history_lines   : 512,
      tags            : 128,
      largest_packet  : 9216,
      channels        : 1,
      fills           : 16,
      channel_waits   : 8,
      collector_depth : 32,
      held_lines      : 1024,
      held_descriptors: 64,
      hole_entries    : 16,
      output_allowance: 1
  };

  localparam build_t BUILD_LAYOUT = '{
      beat_bytes      : 4,
      classes         : 2,
      segment_bits    : 256,
      copies          : 2,
      flows           : 16,
      buckets         : 64,
      slots           : 4,
      extension_rows  : 16,
      tracker_entries : 8,
      reorder_entries : 16,
      cache_records   : 16,
      history_lines   : 32,
      tags            : 16,
      largest_packet  : 1024,
      channels        : 2,
      fills           : 4,
      channel_waits   : 4,
      collector_depth : 16,
      held_lines      : 64,
      held_descriptors: 8,
      hole_entries    : 4,
      output_allowance: 4
  };

`ifdef DMSN_BUILD_SMALL
  localparam build_t BUILD = BUILD_SMALL;
  localparam string BUILD_NAME = "small";
`elsif DMSN_BUILD_LAYOUT
  localparam build_t BUILD = BUILD_LAYOUT;
  localparam string BUILD_NAME = "layout";
`else
  localparam build_t BUILD = BUILD_LARGE;
  localparam string BUILD_NAME = "large";
`endif

  // ==========================================================================
  // Derived sizes
  // ==========================================================================

  localparam int BEAT_BYTES = BUILD.beat_bytes;
  localparam int BEAT_BITS = 8 * BEAT_BYTES;
  localparam int BEAT_COUNT_BITS = $clog2(BEAT_BYTES + 1);
  localparam int CLASSES = BUILD.classes;
  localparam int FILTERS = CLASSES + 1;
  localparam int FILTER_BITS = $clog2(FILTERS);
  localparam int HASHES = 8;
  localparam int SEGMENT_BITS = BUILD.segment_bits;
  localparam int HASH_BITS = $clog2(SEGMENT_BITS);
  localparam int COPIES = BUILD.copies;
  localparam int FLOWS = BUILD.flows;
  localparam int FLOW_BITS = $clog2(FLOWS);
  localparam int BUCKETS = BUILD.buckets;
  localparam int BUCKET_BITS = $clog2(BUCKETS);
  localparam int SLOTS = BUILD.slots;
  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam int EXTENSION_ROWS = BUILD.extension_rows;
  localparam int ROWS = BUCKETS + EXTENSION_ROWS;
  localparam int ROW_BITS = $clog2(ROWS);
  localparam int TRACKER_ENTRIES = BUILD.tracker_entries;
  localparam int TRACKER_BITS = $clog2(TRACKER_ENTRIES);
  localparam int REORDER_ENTRIES = BUILD.reorder_entries;
  localparam int REORDER_BITS = $clog2(REORDER_ENTRIES);
  localparam int CACHE_RECORDS = BUILD.cache_records;
  localparam int CACHE_WAYS = 4;
  localparam int CACHE_SETS = CACHE_RECORDS / CACHE_WAYS;
  localparam int HISTORY_LINES = BUILD.history_lines;
  localparam int LINE_BITS = $clog2(HISTORY_LINES);
  localparam int TAGS = BUILD.tags;
  localparam int TAG_BITS = $clog2(TAGS);
  localparam int LARGEST_PACKET = BUILD.largest_packet;
  localparam int CHANNELS = BUILD.channels;
  localparam int FILLS = BUILD.fills;
  localparam int FILL_BITS = $clog2(FILLS);
  localparam int CHANNEL_WAITS = BUILD.channel_waits;
  localparam int COLLECTOR_DEPTH = BUILD.collector_depth;
  localparam int HELD_LINES = BUILD.held_lines;
  localparam int HELD_LINE_BITS = $clog2(HELD_LINES);
  localparam int HELD_DESCRIPTORS = BUILD.held_descriptors;
  localparam int DESCRIPTOR_BITS = $clog2(HELD_DESCRIPTORS);
  localparam int HOLE_ENTRIES = BUILD.hole_entries;
  localparam int HOLE_BITS = $clog2(HOLE_ENTRIES);

  // Fixed field widths
  localparam int GEN_BITS = 64;
  localparam int SEQ_BITS = 32;
  localparam int GROUPS = 16;
  localparam int SIG_BITS = 16;
  localparam int RECORD_BITS = 16;
  localparam int FP_BITS = 10;
  localparam int POS_BITS = 14;
  localparam int LENGTH_BITS = 14;
  localparam int CARRY_BITS = 6;
  localparam int CLASS_BITS = 3;
  localparam int FLOW_FIELD_BITS = 16;
  localparam int WINDOW_HASH_BITS = 12;
  localparam int BUCKET_HASH_BITS = 22;
  localparam int DISTANCES = 16;

  // Policing. A level holds candidates with 16 fraction bits, a rate is in
  // candidates per 256 payload bytes with 8 fraction bits, so the refill of
  // one byte is the rate in level units, and a burst is whole candidates.
  localparam int POLICE_RATE_BITS = 16;
  localparam int POLICE_BURST_BITS = 8;
  localparam int POLICE_FRACTION_BITS = 16;
  localparam int POLICE_LEVEL_BITS = POLICE_BURST_BITS + POLICE_FRACTION_BITS;
  localparam int GROUP_BITS = 4;

  // Bytes and lines
  localparam int LINE_BYTES = 64;
  localparam int TAIL_BYTES = 63;
  localparam int MAX_SIGNATURE = 64;
  localparam int MIN_SIGNATURE = 2;
  localparam int BEATS_PER_LINE = LINE_BYTES / BEAT_BYTES;
  localparam int BEAT_INDEX_BITS = (BEATS_PER_LINE > 1) ? $clog2(BEATS_PER_LINE) : 1;
  localparam int MAX_CLASS_LENGTH = (CLASSES == 8) ? 16 : 4;
  localparam int HISTORY_BYTES = MAX_CLASS_LENGTH - 1;
  localparam int WINDOW_BYTES = BEAT_BYTES + HISTORY_BYTES;

  // Records and reports
  localparam int RECORD_BYTES = 128;
  localparam int RECORD_KEPT_BYTES = 96;
  localparam int RECORD_SIGNATURE_END = 95;
  localparam int REPORT_CAP = 16;
  localparam int MATCH_COUNT_BITS = 5;
  localparam int REPORT_HEADER_BYTES = 16;
  localparam int REPORT_ENTRY_BYTES = 4;
  localparam int HEADER_BEATS = (REPORT_HEADER_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;

  // Rate match. A report is charged at its largest size when its packet's
  // last beat is accepted and settled once its size is known. At least the
  // header beats are withheld after every last beat, and two when reassembly
  // is on or the packet is a released segment, because the hold decision and
  // the release reader need a packet boundary of two cycles.
  localparam int REPORT_BEATS_MAX = (REPORT_HEADER_BYTES + REPORT_CAP * REPORT_ENTRY_BYTES
                                     + BEAT_BYTES - 1) / BEAT_BYTES;
  localparam int REPORT_CHARGE_BITS = $clog2(REPORT_BEATS_MAX + 1);
  localparam int OUTPUT_ALLOWANCE = BUILD.output_allowance;
  localparam int MISS_ALLOWANCE_WANTED = OUTPUT_ALLOWANCE + 4 * REPORT_BEATS_MAX;
  localparam int MISS_ALLOWANCE_TAGS = (TAGS / 2) * HEADER_BEATS - REPORT_BEATS_MAX;
  localparam int MISS_ALLOWANCE = (MISS_ALLOWANCE_WANTED < MISS_ALLOWANCE_TAGS)
                                ? MISS_ALLOWANCE_WANTED : MISS_ALLOWANCE_TAGS;
  localparam int PACKET_GAP = HEADER_BEATS;
  localparam int HOLD_GAP = (HEADER_BEATS > 2) ? HEADER_BEATS : 2;

  // Release read from VERSION
  localparam logic [7:0] RELEASE_MAJOR = 8'd1;
  localparam logic [7:0] RELEASE_MINOR = 8'd6;

  // AXI
  localparam int AXI_ADDR_BITS = 64;
  localparam int AXI_DATA_BITS = 256;
  // Channel 0 carries ring reads beside its fills, so it has one more ID bit
  localparam int AXI_ID_BITS = 7;
  localparam int AXI1_ID_BITS = 6;
  localparam int AXIL_ADDR_BITS = 12;
  localparam int AXIL_DATA_BITS = 32;
  localparam int RING_ID = (1 << AXI_ID_BITS) - 1;
  localparam int RECORD_BEATS = RECORD_BYTES * 8 / AXI_DATA_BITS;

  // Fixed pipeline figures shared between units
  localparam int HISTORY_WINDOW_LATENCY = 3;
  localparam int HISTORY_INFO_LATENCY = 1;
  localparam int HISTORY_BEAT_LATENCY = 2;
  localparam int TRACKER_DRAIN_LATENCY = 1;
  localparam int FRONT_DRAIN_CYCLES = 24;

  // Elaboration checks
  localparam int HISTORY_NEEDED = 1 + (LARGEST_PACKET + LINE_BYTES - 1) / LINE_BYTES;
  localparam int HISTORY_MARGIN = HISTORY_LINES / 4;

  // Reassembly admission. The input waits at a packet boundary while a
  // segment of a holding flow is undecided, and withholds at least two
  // cycles after every last beat while reassembly is active, so a flush by
  // timeout or CTRL meets at most one undecided segment, and a refused
  // segment joins alone. A hold therefore keeps room for itself and for one
  // joiner.
  localparam int LARGEST_LINES = LARGEST_PACKET / LINE_BYTES;
  localparam int RESERVE_LINES = LARGEST_LINES;
  localparam int RESERVE_DESCRIPTORS = 1;
  localparam int HOLD_ADMIT_LINES = LARGEST_LINES + RESERVE_LINES;
  localparam int HOLD_ADMIT_DESCRIPTORS = 1 + RESERVE_DESCRIPTORS;
  localparam int HOLD_DECISION_STAGE = 3;
  localparam int RELEASE_DECISION_STAGE = 4;

  // ==========================================================================
  // Scalar types
  // ==========================================================================

  typedef logic [7:0] byte_t;
  typedef logic [GEN_BITS-1:0] gen_t;
  typedef logic [TAG_BITS-1:0] tag_t;
  typedef logic [POS_BITS-1:0] pos_t;
  typedef logic [LENGTH_BITS-1:0] length_t;
  typedef logic [CARRY_BITS-1:0] carry_t;
  typedef logic [CLASS_BITS-1:0] class_t;
  typedef logic [FILTER_BITS-1:0] filter_t;
  typedef filter_t [CLASSES-1:0] filter_map_t;
  typedef logic [HASH_BITS-1:0] hash_t;
  typedef logic [BUCKET_BITS-1:0] bucket_t;
  typedef logic [ROW_BITS-1:0] row_t;
  typedef logic [FP_BITS-1:0] fp_t;
  typedef logic [RECORD_BITS-1:0] record_t;
  typedef logic [FILL_BITS-1:0] fill_id_t;
  typedef logic [SIG_BITS-1:0] sig_t;
  typedef logic [TRACKER_BITS-1:0] entry_t;
  typedef logic [REORDER_BITS-1:0] slot_index_t;
  typedef logic [LINE_BITS-1:0] line_t;
  typedef logic [GROUPS-1:0] group_mask_t;
  typedef logic [MATCH_COUNT_BITS-1:0] match_count_t;
  typedef byte_t [RECORD_KEPT_BYTES-1:0] record_data_t;
  typedef byte_t [LINE_BYTES-1:0] line_data_t;
  typedef byte_t [BEAT_BYTES-1:0] beat_data_t;
  typedef byte_t [WINDOW_BYTES-1:0] window_bytes_t;
  typedef logic [SEQ_BITS-1:0] seq_t;
  typedef logic [HELD_LINE_BITS-1:0] held_line_t;
  typedef logic [DESCRIPTOR_BITS-1:0] held_descriptor_t;
  typedef logic [HOLE_BITS-1:0] hole_t;
  typedef logic [GROUP_BITS-1:0] group_t;
  typedef logic [POLICE_RATE_BITS-1:0] police_rate_t;
  typedef logic [POLICE_BURST_BITS-1:0] police_burst_t;
  typedef logic [POLICE_LEVEL_BITS-1:0] police_level_t;

  // Class lengths in index order
  function automatic int class_length(input int index);
    if (CLASSES == 8) begin
      case (index)
        0: return 2;
        1: return 3;
        2: return 4;
        3: return 5;
        4: return 6;
        5: return 8;
        6: return 12;
        default: return 16;
      endcase
    end else begin
      return (index == 0) ? 2 : 4;
    end
  endfunction

  // ==========================================================================
  // Port field layouts
  // ==========================================================================

  typedef struct packed {
    logic                             eos;
    group_mask_t                      group_mask;
    logic                             stream;
    logic [SEQ_BITS-1:0]              seq;
    logic [FLOW_FIELD_BITS-1:0] flow;
  } tuser_in_t;

  typedef struct packed {
    logic      report;
    tuser_in_t fields;
  } tuser_out_t;

  localparam int TUSER_IN_BITS = $bits(tuser_in_t);
  localparam int TUSER_OUT_BITS = $bits(tuser_out_t);

  // ==========================================================================
  // Reassembly: ingress and the held-segment buffer
  // ==========================================================================

  // Hole entry as ingress sees it at its decision stage
  typedef struct packed {
    logic releasing;
    seq_t start;
    seq_t tcp_end;
  } hole_view_t;

  // Requests at ingress stage 3 (first beat) and stage 4 (last beat)
  typedef enum logic [1:0] {
    HOLE_HOLD        = 2'd0,
    HOLE_JOIN        = 2'd1,
    HOLE_REFUSE_JOIN = 2'd2
  } hold_op_e;

  typedef struct packed {
    hold_op_e  op;
    logic      found;
    hole_t     entry;
    tuser_in_t user;
  } hold_request_t;

  typedef struct packed {
    logic  fill;
    hole_t entry;
  } release_request_t;

  // Beat of a diverted segment. Length, cut and TCP end are valid on the
  // last beat only.
  typedef struct packed {
    logic                       last;
    beat_data_t                 data;
    logic [BEAT_COUNT_BITS-1:0] count;
    length_t                    length;
    logic                       cut;
    seq_t                       tcp_end;
  } held_beat_t;

  // Beat of a released segment offered to the ingress arbiter
  typedef struct packed {
    beat_data_t            data;
    logic [BEAT_BYTES-1:0] keep;
    logic                  last;
    logic                  cut;
    logic                  fill;
    tuser_in_t             user;
  } release_beat_t;

  typedef struct packed {
    logic [HELD_LINE_BITS:0]  lines;
    logic [DESCRIPTOR_BITS:0] descriptors;
    logic [HOLE_BITS:0]       entries;
  } reassembly_status_t;

  // ==========================================================================
  // Front end: ingress, window, hash, Bloom array, collector
  // ==========================================================================

  // Policing of a packet, sampled with its first beat. A policed packet is
  // charged to its group, a dropped one has an empty mask and loses every
  // hit without a charge, and an open one keeps every hit.
  typedef enum logic [1:0] {
    POLICE_OPEN    = 2'd0,
    POLICE_CHARGED = 2'd1,
    POLICE_DROPPED = 2'd2
  } police_mode_e;

  // Refill is the rate times the beat's bytes, in level units. Fresh starts
  // the group's level at the burst (first packet after the group's enable).
  typedef struct packed {
    police_mode_e  mode;
    group_t        group;
    logic          fresh;
    police_burst_t burst;
    police_level_t refill;
  } beat_police_t;

  // Per-beat sideband carried down the fixed pipeline
  typedef struct packed {
    beat_police_t               police;
    tag_t                       tag;
    pos_t                       offset;
    logic [BEAT_COUNT_BITS-1:0] count;
    logic                       first;
    logic                       last;
    carry_t                     carried;
    filter_map_t                map;
  } beat_meta_t;

  // ingress to window
  typedef struct packed {
    beat_meta_t                meta;
    beat_data_t                data;
    byte_t [HISTORY_BYTES-1:0] carry;
  } ingress_beat_t;

  // window onwards, bytes indexed so that entry HISTORY_BYTES + i is beat byte i
  typedef struct packed {
    beat_meta_t    meta;
    window_bytes_t folded;
    window_bytes_t raw;
  } scan_beat_t;

  typedef logic [BEAT_BYTES-1:0][CLASSES-1:0] probe_mask_t;
  typedef logic [CLASSES-1:0] class_family_t;
  typedef hash_t [BEAT_BYTES-1:0][CLASSES-1:0][HASHES-1:0] probe_hash_t;

  // collector to tracker
  typedef struct packed {
    logic        mark;
    logic        last;
    tag_t        tag;
    pos_t        end_pos;
    class_t      class_index;
    bucket_t     bucket;
    fp_t         fp_folded;
    fp_t         fp_exact;
    slot_index_t slot;
  } candidate_t;

  // ==========================================================================
  // Bucket table
  // ==========================================================================

  typedef struct packed {
    logic    valid;
    logic    nocase;
    fp_t     fp;
    record_t record;
  } bucket_slot_t;

  typedef struct packed {
    logic                     next_valid;
    row_t                     next;
    bucket_slot_t [SLOTS-1:0] slot;
  } bucket_row_t;

  typedef struct packed {
    logic        write;
    row_t        row;
    bucket_row_t data;
  } bucket_request_t;

  // ==========================================================================
  // Hash keys
  // ==========================================================================

  // Family 0 hashes with key bank A and family 1 with bank B. Key matrix
  // K[d] maps a folded byte x to y with y[r] the parity of K[d][r] & x.
  localparam int FAMILIES = 2;
  localparam int KEY_TRIANGLE_BITS = 28;
  localparam logic FAMILY_A = 1'b0;
  localparam logic FAMILY_B = 1'b1;

  typedef logic [7:0][7:0] key_matrix_t;
  typedef key_matrix_t [DISTANCES-1:0] key_t;
  typedef key_t [FAMILIES-1:0] key_banks_t;
  typedef logic [FILTERS-1:0] filter_flags_t;
  typedef logic [FAMILIES-1:0] bank_flags_t;

  function automatic byte_t key_product(input key_matrix_t matrix, input byte_t value);
    byte_t result;
    for (int row = 0; row < 8; row++) begin
      result[row] = ^(matrix[row] & value);
    end
    return result;
  endfunction

  // ==========================================================================
  // Back end: tracker, cache, comparator, history, release
  // ==========================================================================

  // Record lookup context, travels with the record through cache and compare
  typedef struct packed {
    entry_t  entry;
    tag_t    tag;
    pos_t    end_pos;
    class_t  class_index;
    record_t record;
  } lookup_t;

  typedef struct packed {
    logic         valid;
    lookup_t      lookup;
    logic         error;
    record_data_t data;
  } record_lane_t;

  typedef struct packed {
    logic   valid;
    entry_t entry;
    logic   match;
    logic   error;
    sig_t   sig;
  } compare_result_t;

  typedef struct packed {
    gen_t        generation;
    group_mask_t group_mask;
    carry_t      carried;
    logic        first_match_mode;
    logic        gap;
    logic        held;
    line_t       first_line;
    tuser_in_t   user;
  } packet_info_t;

  typedef struct packed {
    length_t length;
    logic    oversize;
  } packet_end_t;

  typedef struct packed {
    packet_info_t info;
    logic         ended;
    packet_end_t  closing;
  } packet_entry_t;

  typedef struct packed {
    line_t                      line;
    logic [BEAT_INDEX_BITS-1:0] beat;
    beat_data_t                 data;
  } history_write_t;

  typedef struct packed {
    slot_index_t  slot;
    logic         mark;
    logic         last;
    tag_t         tag;
    pos_t         end_pos;
    logic         scan_error;
    match_count_t match_count;
    sig_t [1:0]   sig;
    entry_t       entry;
  } reorder_write_t;

  // ==========================================================================
  // Command engine, registers, counters
  // ==========================================================================

  typedef enum logic [2:0] {
    OP_NOP     = 3'd0,
    OP_ADD     = 3'd1,
    OP_DELETE  = 3'd2,
    OP_UNLINK  = 3'd3,
    OP_REBUILD = 3'd4,
    OP_INSERT  = 3'd5,
    OP_SWAP    = 3'd6
  } opcode_e;

  typedef enum logic [3:0] {
    ERR_NONE       = 4'd0,
    ERR_OPCODE     = 4'd1,
    ERR_HEAD       = 4'd2,
    ERR_GENERATION = 4'd3,
    ERR_RING_READ  = 4'd4,
    ERR_FULL       = 4'd5,
    ERR_NOT_FOUND  = 4'd6,
    ERR_CLASS      = 4'd7,
    ERR_REBUILD    = 4'd8,
    ERR_FLAGS      = 4'd9,
    ERR_ROW        = 4'd10,
    ERR_PARITY     = 4'd11
  } command_error_e;

  typedef enum logic [1:0] {
    ENGINE_IDLE    = 2'd0,
    ENGINE_RUNNING = 2'd1,
    ENGINE_WAITING = 2'd2,
    ENGINE_STOPPED = 2'd3
  } engine_state_e;

  // Filter write request from the command engine. A set carries the family
  // its indexes were hashed with, and FILTER_FAMILY gives an empty filter a
  // new family.
  typedef enum logic [1:0] {
    FILTER_SET    = 2'd0,
    FILTER_CLEAR  = 2'd1,
    FILTER_FAMILY = 2'd2
  } filter_op_e;

  typedef struct packed {
    filter_op_e         op;
    filter_t            filter;
    logic               family;
    hash_t [HASHES-1:0] index;
  } filter_write_t;

  typedef struct packed {
    logic                       scan_enable;
    logic                       first_match_mode;
    logic                       engine_enable;
    logic [AXI_ADDR_BITS-1:0]   table_base;
    logic [AXI_ADDR_BITS-1:0]   table_base1;
    logic [AXI_ADDR_BITS-1:0]   ring_base;
    logic [4:0]                 ring_size_log2;
    logic [15:0]                ring_producer;
    logic [7:0]                 chain_limit;
    gen_t                       drain_gen;
    logic                       reassembly_enable;
    seq_t                       hold_window;
    logic [31:0]                hold_limit;
    logic                       scrub_enable;
    group_mask_t                police_enable;
    police_rate_t [GROUPS-1:0]  police_rate;
    police_burst_t [GROUPS-1:0] police_burst;
  } config_t;

  typedef struct packed {
    engine_state_e  state;
    command_error_e error;
    logic [15:0]    ring_consumer;
    gen_t           current_gen;
    filter_map_t    map;
  } engine_status_t;

  // Counter indexes
  typedef enum int {
    COUNT_PACKETS_IN,
    COUNT_BYTES_IN,
    COUNT_PACKETS_OUT,
    COUNT_BYTES_OUT,
    COUNT_CANDIDATES,
    COUNT_BUCKET_HITS,
    COUNT_RECORDS_FETCHED,
    COUNT_CACHE_HITS,
    COUNT_CACHE_MISSES,
    COUNT_DRAM_READS,
    COUNT_DRAM_ERRORS,
    COUNT_MATCHES,
    COUNT_REPORT_OVERFLOWS,
    COUNT_SEQUENCE_GAPS,
    COUNT_SCAN_ERRORS,
    COUNT_OVERSIZE,
    COUNT_PROTOCOL_FAULTS,
    COUNT_DESCRIPTORS_DONE,
    COUNT_DESCRIPTORS_FAILED,
    COUNT_INPUT_STALLS,
    COUNT_HELD,
    COUNT_RELEASED,
    COUNT_FLUSHED,
    COUNT_REFUSED,
    COUNT_PROBE_PARITY,
    COUNT_FILTER_REPAIRS,
    COUNT_FILTER_HARD,
    COUNT_CACHE_TAG_PARITY,
    COUNT_CACHE_DATA_PARITY,
    COUNT_FILTER_SCRUBS,
    COUNT_CACHE_SCRUBS,
    COUNT_DRAM_BEATS,
    COUNT_DRAM1_READS,
    COUNT_DRAM1_BEATS,
    COUNT_DRAM1_ERRORS,
    COUNT_CACHE_RETIRED,
    COUNT_POLICED_PACKETS,
    COUNT_DROPPED_0,
    COUNT_DROPPED_1,
    COUNT_DROPPED_2,
    COUNT_DROPPED_3,
    COUNT_DROPPED_4,
    COUNT_DROPPED_5,
    COUNT_DROPPED_6,
    COUNT_DROPPED_7,
    COUNT_DROPPED_8,
    COUNT_DROPPED_9,
    COUNT_DROPPED_10,
    COUNT_DROPPED_11,
    COUNT_DROPPED_12,
    COUNT_DROPPED_13,
    COUNT_DROPPED_14,
    COUNT_DROPPED_15,
    COUNTERS
  } counter_e;

  // A step holds the dropped hits of a whole large-build beat
  localparam int COUNT_STEP_BITS = 9;
  typedef logic [int'(COUNTERS)-1:0][COUNT_STEP_BITS-1:0] counter_steps_t;

  // Interrupt causes
  typedef enum int {
    CAUSE_SCAN_ERROR,
    CAUSE_DESCRIPTOR_FAILED,
    CAUSE_DRAIN_REACHED,
    CAUSE_PROTOCOL_FAULT,
    CAUSE_DRAM_ERROR,
    CAUSE_PARITY_CORRECTED,
    CAUSE_PARITY_HARD,
    CAUSES
  } cause_e;

  typedef logic [int'(CAUSES)-1:0] causes_t;

  // ==========================================================================
  // Parity errors
  // ==========================================================================

  // Filter words hold 32 data bits and even parity in 128 x 64 register files
  localparam int FILTER_WORD_BITS = 32;
  localparam int FILTER_STORED_BITS = FILTER_WORD_BITS + 1;
  localparam int CACHE_PARITY_WORD_BITS = 64;
  localparam int PARITY_LOCATION_BITS = 16;

  typedef enum logic [1:0] {
    PARITY_FILTER     = 2'd0,
    PARITY_SHADOW     = 2'd1,
    PARITY_CACHE_TAG  = 2'd2,
    PARITY_CACHE_DATA = 2'd3
  } parity_array_e;

  typedef enum logic [1:0] {
    PARITY_ON_USE   = 2'd0,
    PARITY_BY_SCRUB = 2'd1,
    PARITY_HARD     = 2'd2,
    PARITY_ON_SET   = 2'd3
  } parity_kind_e;

  // Filter location: {filter, segment, word}. Cache location: {set, way,
  // data word}, with the word zero for a tag entry.
  typedef struct packed {
    logic                            valid;
    parity_array_e                   array;
    parity_kind_e                    kind;
    logic [PARITY_LOCATION_BITS-1:0] location;
  } parity_event_t;

  // Record cache ways retired after a repeated data failure, read from
  // CACHE_RETIRED: the count and the {set, way} of the latest
  typedef struct packed {
    logic [15:0] count;
    logic [15:0] line;
  } cache_retired_t;

endpackage
