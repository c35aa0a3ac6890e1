// ============================================================================
// dmsn_cache_scrub.sv : background parity scrub of the record cache
// ============================================================================

module dmsn_cache_scrub
  import dmsn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic scrub_enable,
    input logic tag_stage_idle,
    input logic repair_empty,

    // Line at the pointer
    output logic [            $clog2(CACHE_SETS)-1:0] scrub_set,
    output logic [            $clog2(CACHE_WAYS)-1:0] scrub_way,
    output logic [            $clog2(CACHE_SETS)-1:0] scrub_load_set,
    input  logic                                      line_valid,
    input  logic                                      line_loaded,
    input  logic [RECORD_BITS-$clog2(CACHE_SETS)-1:0] line_tag,
    input  logic                                      line_parity,
    output logic                                      scrub_read,

    // Lookup hits, which count as visits
    input logic [1:0]                         lookup_hit,
    input logic [1:0][$clog2(CACHE_SETS)-1:0] lookup_set,
    input logic [1:0][        CACHE_WAYS-1:0] lookup_way_hit,

    // Data checks of both read ports
    input logic [1:0][$bits(record_data_t)/CACHE_PARITY_WORD_BITS-1:0] word_bad,

    // Check of the line read in the cycle before
    output logic                             check_tag_bad,
    output logic                             check_data_bad,
    output logic                             check_data_good,
    output logic    [$clog2(CACHE_SETS)-1:0] check_set,
    output logic    [$clog2(CACHE_WAYS)-1:0] check_way,
    output record_t                          check_record,
    output logic                             scrub_pass
);

  localparam int SET_BITS = $clog2(CACHE_SETS);
  localparam int WAY_BITS = $clog2(CACHE_WAYS);
  localparam int LINE_TAG_BITS = RECORD_BITS - SET_BITS;
  localparam int INDEX_BITS = SET_BITS + WAY_BITS;
  localparam int DATA_WORDS = $bits(record_data_t) / CACHE_PARITY_WORD_BITS;

  typedef logic [SET_BITS-1:0] set_t;
  typedef logic [WAY_BITS-1:0] way_t;
  typedef logic [INDEX_BITS-1:0] index_t;

  // ==========================================================================
  // Pointer
  // ==========================================================================

  index_t       pointer_q;
  set_t         set_next;
  logic   [1:0] lane_visit;
  logic         visit;
  logic         advance;

  assign {scrub_set, scrub_way} = pointer_q;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_visit[lane] = lookup_hit[lane] && (lookup_set[lane] == scrub_set)
                      && lookup_way_hit[lane][scrub_way];
    end
  end

  assign visit = |lane_visit;

  // Invalid lines are passed over in any cycle. A valid one is read while
  // the tag stage is idle on the pointer's set and no repair is queued.
  assign scrub_read = scrub_enable && tag_stage_idle && line_loaded && repair_empty && line_valid;
  assign advance = scrub_enable && (!line_valid || scrub_read || visit);

  // The set that an idle tag stage probes next cycle. A step by a lookup's
  // visit is left out, to keep the compare off this path, and costs a cycle.
  assign set_next = (scrub_way == way_t'(CACHE_WAYS - 1)) ? scrub_set + 1'b1 : scrub_set;
  assign scrub_load_set = (scrub_enable && (!line_valid || scrub_read)) ? set_next : scrub_set;

  assign scrub_pass = advance && (pointer_q == index_t'(CACHE_RECORDS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (advance) begin
      pointer_q <= pointer_q + 1'b1;
    end
  end

  // ==========================================================================
  // Check
  // ==========================================================================

  logic                     check_q;
  set_t                     check_set_q;
  way_t                     check_way_q;
  logic [LINE_TAG_BITS-1:0] check_tag_q;
  logic                     check_parity_q;
  logic [   DATA_WORDS-1:0] word_failed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
    end else begin
      check_q <= scrub_read;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_read) begin
      check_set_q    <= scrub_set;
      check_way_q    <= scrub_way;
      check_tag_q    <= line_tag;
      check_parity_q <= line_parity;
    end
  end

  // The line was valid when read
  assign check_tag_bad = check_q && (^{check_tag_q, 1'b1, check_parity_q});

  assign word_failed = word_bad[0] | word_bad[1];

  // Data read beside a failing tag belongs to no known record, so it is
  // neither counted nor invalidated by record.
  assign check_data_bad = check_q && !check_tag_bad && (word_failed != '0);
  assign check_data_good = check_q && !check_tag_bad && (word_failed == '0);

  assign check_set = check_set_q;
  assign check_way = check_way_q;
  // Two channels interleave records by bit 0, which the tag keeps
  if (CHANNELS > 1) begin : g_interleaved
    assign check_record = {check_tag_q[LINE_TAG_BITS-1:1], check_set_q, check_tag_q[0]};
  end else begin : g_linear
    assign check_record = {check_tag_q, check_set_q};
  end

endmodule
