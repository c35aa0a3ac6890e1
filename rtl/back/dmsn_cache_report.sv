// ============================================================================
// dmsn_cache_report.sv : record cache counters, causes and parity log
// ============================================================================

module dmsn_cache_report
  import dmsn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tag checks of s1
    input logic [1:0]                         lane_miss,
    input logic [1:0]                         lane_probe,
    input logic [1:0][$clog2(CACHE_SETS)-1:0] probe_set,
    input logic [1:0][        CACHE_WAYS-1:0] way_bad,

    // Data checks of s2
    input logic [1:0]                                                  lane_counted,
    input logic [1:0]                                                  lane_failed,
    input logic [1:0]                                                  hard_failed,
    input logic [1:0]                                                  lane_retire,
    input logic [1:0][                         $clog2(CACHE_SETS)-1:0] checked_set,
    input logic [1:0][                         $clog2(CACHE_WAYS)-1:0] checked_way,
    input logic [1:0][$bits(record_data_t)/CACHE_PARITY_WORD_BITS-1:0] word_bad,

    // Scrub checks
    input logic                          scrub_tag_bad,
    input logic                          scrub_data_bad,
    input logic                          scrub_retire,
    input logic [$clog2(CACHE_SETS)-1:0] scrub_set,
    input logic [$clog2(CACHE_WAYS)-1:0] scrub_way,
    input logic                          scrub_pass,

    output counter_steps_t cache_counts,
    output causes_t        cache_causes,
    output parity_event_t  cache_regs_parity_event,
    output cache_retired_t cache_regs_retired
);

  localparam int SET_BITS = $clog2(CACHE_SETS);
  localparam int WAY_BITS = $clog2(CACHE_WAYS);
  localparam int DATA_WORDS = $bits(record_data_t) / CACHE_PARITY_WORD_BITS;
  localparam int WORD_BITS = $clog2(DATA_WORDS);

  typedef logic [SET_BITS-1:0] set_t;
  typedef logic [WAY_BITS-1:0] way_t;
  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic [DATA_WORDS-1:0] word_flags_t;

  function automatic logic [PARITY_LOCATION_BITS-1:0] location(input set_t set, input way_t way,
                                                               input word_t word);
    return PARITY_LOCATION_BITS'({set, way, word});
  endfunction

  function automatic way_t lowest_way(input logic [CACHE_WAYS-1:0] flags);
    way_t way;
    way = '0;
    for (int index = CACHE_WAYS - 1; index >= 0; index--) begin
      if (flags[index]) begin
        way = way_t'(index);
      end
    end
    return way;
  endfunction

  function automatic word_t lowest_word(input word_flags_t flags);
    word_t word;
    word = '0;
    for (int index = DATA_WORDS - 1; index >= 0; index--) begin
      if (flags[index]) begin
        word = word_t'(index);
      end
    end
    return word;
  endfunction

  // ==========================================================================
  // Failures of the cycle
  // ==========================================================================

  logic [1:0] tag_bad;
  logic [1:0] first_failed;

  assign first_failed = lane_failed & ~hard_failed;

  // Every lane that finds a failing entry counts once, and so does every
  // failing entry that the scrub finds, also when they meet in one cycle
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      tag_bad[lane] = lane_probe[lane] && (way_bad[lane] != '0);
    end
  end

  // ==========================================================================
  // Parity log
  // ==========================================================================

  parity_event_t event_next;

  // One event a cycle, data before tags and lane 0 before lane 1
  always_comb begin
    event_next = '0;
    for (int lane = 1; lane >= 0; lane--) begin
      if (tag_bad[lane]) begin
        event_next = '{
            1'b1,
            PARITY_CACHE_TAG,
            PARITY_ON_USE,
            location(probe_set[lane], lowest_way(way_bad[lane]), '0)
        };
      end
    end
    if (scrub_tag_bad) begin
      event_next = '{1'b1, PARITY_CACHE_TAG, PARITY_BY_SCRUB, location(scrub_set, scrub_way, '0)};
    end
    if (scrub_data_bad) begin
      event_next = '{
          1'b1,
          PARITY_CACHE_DATA,
          scrub_retire ? PARITY_HARD : PARITY_BY_SCRUB,
          location(scrub_set, scrub_way, lowest_word(word_bad[0] | word_bad[1]))
      };
    end
    for (int lane = 1; lane >= 0; lane--) begin
      if (lane_failed[lane]) begin
        event_next = '{
            1'b1,
            PARITY_CACHE_DATA,
            (hard_failed[lane] || lane_retire[lane]) ? PARITY_HARD : PARITY_ON_USE,
            location(checked_set[lane], checked_way[lane], lowest_word(word_bad[lane]))
        };
      end
    end
  end

  // ==========================================================================
  // Registered steps and pulses
  // ==========================================================================

  logic          [1:0] hits_q;
  logic          [1:0] misses_q;
  logic          [1:0] tag_failures_q;
  logic          [1:0] data_failures_q;
  logic                scrub_passes_q;
  logic          [1:0] retirements_q;
  logic                corrected_q;
  logic                hard_q;
  parity_event_t       event_q;

  // A lookup that fails its data check is counted when it is answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hits_q          <= '0;
      misses_q        <= '0;
      tag_failures_q  <= '0;
      data_failures_q <= '0;
      scrub_passes_q  <= 1'b0;
      retirements_q   <= '0;
      corrected_q     <= 1'b0;
      hard_q          <= 1'b0;
      event_q         <= '0;
    end else begin
      hits_q <= 2'(lane_counted[0] && !first_failed[0]) + 2'(lane_counted[1] && !first_failed[1]);
      misses_q <= 2'(lane_miss[0]) + 2'(lane_miss[1]);
      tag_failures_q <= 2'(tag_bad[0]) + 2'(tag_bad[1]) + 2'(scrub_tag_bad);
      data_failures_q <= 2'(lane_failed[0]) + 2'(lane_failed[1]) + 2'(scrub_data_bad);
      scrub_passes_q <= scrub_pass;
      retirements_q <= 2'(lane_retire[0]) + 2'(lane_retire[1]) + 2'(scrub_retire);
      corrected_q     <= (tag_bad != 2'b00) || scrub_tag_bad || scrub_data_bad
                       || (first_failed != 2'b00);
      hard_q <= (hard_failed != 2'b00) || (lane_retire != 2'b00) || scrub_retire;
      event_q <= event_next;
    end
  end

  always_comb begin
    cache_counts = '0;
    cache_counts[COUNT_CACHE_HITS] = COUNT_STEP_BITS'(hits_q);
    cache_counts[COUNT_CACHE_MISSES] = COUNT_STEP_BITS'(misses_q);
    cache_counts[COUNT_CACHE_TAG_PARITY] = COUNT_STEP_BITS'(tag_failures_q);
    cache_counts[COUNT_CACHE_DATA_PARITY] = COUNT_STEP_BITS'(data_failures_q);
    cache_counts[COUNT_CACHE_SCRUBS] = COUNT_STEP_BITS'(scrub_passes_q);
    cache_counts[COUNT_CACHE_RETIRED] = COUNT_STEP_BITS'(retirements_q);
    cache_causes = '0;
    cache_causes[CAUSE_PARITY_CORRECTED] = corrected_q;
    cache_causes[CAUSE_PARITY_HARD] = hard_q;
  end

  assign cache_regs_parity_event = event_q;

  // ==========================================================================
  // Retired ways
  // ==========================================================================

  // The register shows the count and the latest way, lane 1 after lane 0
  logic [15:0] retired_count_q;
  logic [15:0] retired_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_count_q <= '0;
      retired_line_q  <= '0;
    end else begin
      retired_count_q <= retired_count_q + 16'(lane_retire[0]) + 16'(lane_retire[1])
                       + 16'(scrub_retire);
      if (scrub_retire) begin
        retired_line_q <= 16'({scrub_set, scrub_way});
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (lane_retire[lane]) begin
          retired_line_q <= 16'({checked_set[lane], checked_way[lane]});
        end
      end
    end
  end

  assign cache_regs_retired = '{count: retired_count_q, line: retired_line_q};

endmodule
