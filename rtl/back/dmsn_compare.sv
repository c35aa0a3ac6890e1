// ============================================================================
// dmsn_compare.sv : two-lane record comparator
// ============================================================================

module dmsn_compare
  import dmsn_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  record_lane_t    [1:0] cache_compare_lane,
    output logic                  compare_history_valid,
    output tag_t                  compare_history_tag,
    output pos_t                  compare_history_end_pos,
    input  line_data_t            history_compare_window,
    input  packet_info_t          history_compare_info,
    output compare_result_t [1:0] compare_tracker_result
);

  // ==========================================================================
  // Record layout and stage types
  // ==========================================================================

  localparam int SIGNATURE_START = RECORD_KEPT_BYTES - MAX_SIGNATURE;
  localparam int BYTE_GROUPS = LINE_BYTES / 8;
  localparam int HALF_BITS = GEN_BITS / 2;
  localparam int START_BITS = POS_BITS + 2;
  localparam int FIELD_BITS = 16;
  localparam int BOUND_BITS = ((START_BITS > FIELD_BITS) ? START_BITS : FIELD_BITS) + 1;
  localparam logic [7:0] LENGTH_MIN = 8'(MIN_SIGNATURE);
  localparam logic [7:0] LENGTH_MAX = 8'(MAX_SIGNATURE);
  localparam logic [7:0] CLASS_COUNT = 8'(CLASSES);
  localparam logic [7:0] GROUP_MAX = 8'(GROUPS - 1);
  localparam logic [8:0] SIGNATURE_SPAN = 9'(MAX_SIGNATURE);

  typedef byte_t [MAX_SIGNATURE-1:0] signature_t;
  typedef logic signed [START_BITS-1:0] start_t;
  typedef logic signed [BOUND_BITS-1:0] bound_t;
  typedef logic [HALF_BITS-1:0] half_t;

  // Parsed record
  typedef struct packed {
    entry_t                   entry;
    logic                     error;
    logic                     class_match;
    sig_t                     sig;
    logic                     nocase;
    logic [3:0]               group;
    gen_t                     add_gen;
    gen_t                     delete_gen;
    start_t                   start;
    logic                     position_ok;
    logic                     carry_allowed;
    logic [MAX_SIGNATURE-1:0] byte_mask;
    signature_t               signature;
  } parsed_t;

  // Partial checks after the window arrives
  typedef struct packed {
    entry_t                 entry;
    logic                   error;
    logic                   static_ok;
    sig_t                   sig;
    logic [BYTE_GROUPS-1:0] group_equal;
    logic                   add_high_less;
    logic                   add_high_equal;
    logic                   add_low_ok;
    logic                   delete_high_less;
    logic                   delete_high_equal;
    logic                   delete_low_ok;
  } partial_t;

  function automatic byte_t fold(input byte_t value);
    return (value >= 8'h41 && value <= 8'h5A) ? (value | 8'h20) : value;
  endfunction

  function automatic logic [7:0] field8(input record_data_t data, input int index);
    return data[index];
  endfunction

  function automatic logic [FIELD_BITS-1:0] field16(input record_data_t data, input int index);
    return {data[index+1], data[index]};
  endfunction

  function automatic gen_t field64(input record_data_t data, input int index);
    gen_t value;
    for (int i = 0; i < 8; i++) begin
      value[8*i+:8] = data[index+i];
    end
    return value;
  endfunction

  // ==========================================================================
  // Window request
  // ==========================================================================

  assign compare_history_valid = cache_compare_lane[0].valid | cache_compare_lane[1].valid;
  assign compare_history_tag     = cache_compare_lane[0].valid ? cache_compare_lane[0].lookup.tag
                                                               : cache_compare_lane[1].lookup.tag;
  assign compare_history_end_pos = cache_compare_lane[0].valid ? cache_compare_lane[0].lookup.end_pos
                                                               : cache_compare_lane[1].lookup.end_pos;

  // ==========================================================================
  // Input register
  // ==========================================================================

  logic         [1:0] lane_valid_s1;
  record_lane_t [1:0] lane_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_s1 <= '0;
    end else begin
      lane_valid_s1 <= {cache_compare_lane[1].valid, cache_compare_lane[0].valid};
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_input
    always_ff @(posedge clk) begin
      if (cache_compare_lane[lane].valid) begin
        lane_s1[lane] <= cache_compare_lane[lane];
      end
    end
  end

  // ==========================================================================
  // Parse and fold the signature (stage 1)
  // ==========================================================================

  logic    [1:0] parsed_valid_s2;
  logic    [1:0] parsed_valid_s3;
  parsed_t [1:0] parsed_s1;
  parsed_t [1:0] parsed_s2_q;
  parsed_t [1:0] parsed_s2;
  parsed_t [1:0] parsed_s3;

  for (genvar lane = 0; lane < 2; lane++) begin : g_parse
    logic [7:0] record_length;
    logic [7:0] record_class;
    logic [7:0] record_group;
    logic [FIELD_BITS-1:0] record_offset;
    logic [FIELD_BITS-1:0] record_depth;
    logic length_bad;
    logic class_bad;
    logic class_long;

    assign record_length = field8(lane_s1[lane].data, 18);
    assign record_class = field8(lane_s1[lane].data, 19);
    assign record_group = field8(lane_s1[lane].data, 21);
    assign record_offset = field16(lane_s1[lane].data, 22);
    assign record_depth = field16(lane_s1[lane].data, 24);

    assign length_bad = (record_length < LENGTH_MIN) || (record_length > LENGTH_MAX);
    assign class_bad = (record_class >= CLASS_COUNT);

    always_comb begin
      class_long = 1'b0;
      for (int c = 0; c < CLASSES; c++) begin
        if (record_class == 8'(unsigned'(c)) && 8'(unsigned'(class_length(
                c
            ))) > record_length) begin
          class_long = 1'b1;
        end
      end
    end

    always_comb begin
      parsed_s1[lane].entry = lane_s1[lane].lookup.entry;
      parsed_s1[lane].error         = lane_s1[lane].error | length_bad | class_bad | class_long
                                    | (record_group > GROUP_MAX);
      parsed_s1[lane].class_match = (record_class == 8'(lane_s1[lane].lookup.class_index));
      parsed_s1[lane].sig = field16(lane_s1[lane].data, 16);
      parsed_s1[lane].nocase = lane_s1[lane].data[20][0];
      parsed_s1[lane].group = record_group[3:0];
      parsed_s1[lane].add_gen = field64(lane_s1[lane].data, 0);
      parsed_s1[lane].delete_gen = field64(lane_s1[lane].data, 8);
      parsed_s1[lane].start         = start_t'(lane_s1[lane].lookup.end_pos)
                                    - start_t'(record_length) + start_t'(1);
      parsed_s1[lane].position_ok = 1'b0;
      parsed_s1[lane].carry_allowed = (record_offset == '0) && (record_depth == '0);
      for (int j = 0; j < MAX_SIGNATURE; j++) begin
        parsed_s1[lane].byte_mask[j] = (9'(unsigned'(j)) + {1'b0, record_length}) >= SIGNATURE_SPAN;
        parsed_s1[lane].signature[j] = lane_s1[lane].data[20][0] ?
            fold(lane_s1[lane].data[SIGNATURE_START+j]) : lane_s1[lane].data[SIGNATURE_START+j];
      end
    end

    // ------------------------------------------------------------------------
    // Offset and depth of a match starting inside the segment (stage 2)
    // ------------------------------------------------------------------------

    logic   [FIELD_BITS-1:0] offset_s2;
    logic   [FIELD_BITS-1:0] depth_s2;
    pos_t                    end_pos_s2;
    logic   [  FIELD_BITS:0] depth_limit_s2;
    bound_t                  start_bound_s2;
    bound_t                  offset_bound_s2;

    always_ff @(posedge clk) begin
      if (lane_valid_s1[lane]) begin
        offset_s2  <= record_offset;
        depth_s2   <= record_depth;
        end_pos_s2 <= lane_s1[lane].lookup.end_pos;
      end
    end

    assign depth_limit_s2  = {1'b0, offset_s2} + {1'b0, depth_s2};

    // Widen both sides so that offsets of 0x8000 and above stay positive
    assign start_bound_s2  = bound_t'(signed'(parsed_s2_q[lane].start));
    assign offset_bound_s2 = bound_t'({1'b0, offset_s2});

    always_comb begin
      parsed_s2[lane] = parsed_s2_q[lane];
      parsed_s2[lane].position_ok = (start_bound_s2 >= offset_bound_s2)
                                  && ((depth_s2 == '0)
                                  || ({3'b0, end_pos_s2} < depth_limit_s2));
    end
  end

  // Stage registers

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parsed_valid_s2 <= '0;
      parsed_valid_s3 <= '0;
    end else begin
      parsed_valid_s2 <= lane_valid_s1;
      parsed_valid_s3 <= parsed_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (lane_valid_s1[lane]) begin
        parsed_s2_q[lane] <= parsed_s1[lane];
      end
      if (parsed_valid_s2[lane]) begin
        parsed_s3[lane] <= parsed_s2[lane];
      end
    end
  end

  // ==========================================================================
  // Window compare, carried bound, group and generation halves (stage 3)
  // ==========================================================================

  logic       [1:0] partial_valid_s4;
  partial_t   [1:0] partial_s3;
  partial_t   [1:0] partial_s4;
  line_data_t       window_folded;
  half_t            generation_high;
  half_t            generation_low;

  // Only generation, group mask and carried count are used
  wire              info_unused;
  assign info_unused = ^history_compare_info;

  assign generation_high = history_compare_info.generation[GEN_BITS-1:HALF_BITS];
  assign generation_low = history_compare_info.generation[HALF_BITS-1:0];

  always_comb begin
    for (int j = 0; j < LINE_BYTES; j++) begin
      window_folded[j] = fold(history_compare_window[j]);
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_window
    logic   [LINE_BYTES-1:0] byte_ok;
    start_t                  carried_start;
    logic                    start_in_segment;
    logic                    carry_ok;
    half_t                   add_high;
    half_t                   add_low;
    half_t                   delete_high;
    half_t                   delete_low;

    always_comb begin
      for (int j = 0; j < LINE_BYTES; j++) begin
        byte_ok[j] = !parsed_s3[lane].byte_mask[j]
                   || (parsed_s3[lane].signature[j]
                       == (parsed_s3[lane].nocase ? window_folded[j] : history_compare_window[j]));
      end
    end

    assign carried_start    = parsed_s3[lane].start + start_t'(history_compare_info.carried);
    assign start_in_segment = !parsed_s3[lane].start[START_BITS-1];
    assign carry_ok         = parsed_s3[lane].carry_allowed && !carried_start[START_BITS-1];
    assign add_high         = parsed_s3[lane].add_gen[GEN_BITS-1:HALF_BITS];
    assign add_low          = parsed_s3[lane].add_gen[HALF_BITS-1:0];
    assign delete_high      = parsed_s3[lane].delete_gen[GEN_BITS-1:HALF_BITS];
    assign delete_low       = parsed_s3[lane].delete_gen[HALF_BITS-1:0];

    always_comb begin
      partial_s3[lane].entry = parsed_s3[lane].entry;
      partial_s3[lane].error = parsed_s3[lane].error;
      partial_s3[lane].static_ok         = parsed_s3[lane].class_match
                                         && history_compare_info.group_mask[parsed_s3[lane].group]
                                         && (start_in_segment ? parsed_s3[lane].position_ok
                                                              : carry_ok);
      partial_s3[lane].sig = parsed_s3[lane].sig;
      for (int g = 0; g < BYTE_GROUPS; g++) begin
        partial_s3[lane].group_equal[g] = &byte_ok[8*g+:8];
      end
      partial_s3[lane].add_high_less     = add_high < generation_high;
      partial_s3[lane].add_high_equal    = add_high == generation_high;
      partial_s3[lane].add_low_ok        = add_low <= generation_low;
      partial_s3[lane].delete_high_less  = generation_high < delete_high;
      partial_s3[lane].delete_high_equal = generation_high == delete_high;
      partial_s3[lane].delete_low_ok     = generation_low < delete_low;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_valid_s4 <= '0;
    end else begin
      partial_valid_s4 <= parsed_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (parsed_valid_s3[lane]) begin
        partial_s4[lane] <= partial_s3[lane];
      end
    end
  end

  // ==========================================================================
  // Combine and result register (stage 4)
  // ==========================================================================

  logic   [1:0] result_valid_q;
  entry_t [1:0] result_entry_q;
  logic   [1:0] result_match_q;
  logic   [1:0] result_error_q;
  sig_t   [1:0] result_sig_q;

  for (genvar lane = 0; lane < 2; lane++) begin : g_result
    logic add_ok;
    logic delete_ok;
    logic match;

    assign add_ok    = partial_s4[lane].add_high_less
                     || (partial_s4[lane].add_high_equal && partial_s4[lane].add_low_ok);
    assign delete_ok = partial_s4[lane].delete_high_less
                     || (partial_s4[lane].delete_high_equal && partial_s4[lane].delete_low_ok);
    assign match     = !partial_s4[lane].error && partial_s4[lane].static_ok
                     && (&partial_s4[lane].group_equal) && add_ok && delete_ok;

    always_ff @(posedge clk) begin
      if (partial_valid_s4[lane]) begin
        result_entry_q[lane] <= partial_s4[lane].entry;
        result_match_q[lane] <= match;
        result_error_q[lane] <= partial_s4[lane].error;
        result_sig_q[lane]   <= partial_s4[lane].sig;
      end
    end

    always_comb begin
      compare_tracker_result[lane].valid = result_valid_q[lane];
      compare_tracker_result[lane].entry = result_entry_q[lane];
      compare_tracker_result[lane].match = result_match_q[lane];
      compare_tracker_result[lane].error = result_error_q[lane];
      compare_tracker_result[lane].sig   = result_sig_q[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= '0;
    end else begin
      result_valid_q <= partial_valid_s4;
    end
  end

endmodule
