// ============================================================================
// dmsn_cache_answer.sv : data check, s2 and the result lanes
// ============================================================================

module dmsn_cache_answer
  import dmsn_pkg::*;
  import dmsn_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stage s1
    input logic               replay_s1,
    input logic               invalidate_s1,
    input logic               s1_command_q,
    input logic               s1_retry_q,
    input logic               s1_reentry_q,
    input lookup_t      [1:0] s1_lookup_q,
    input logic         [1:0] lane_lookup,
    input logic         [1:0] hit,
    input way_t         [1:0] hit_way,
    input logic               replay_error,
    input record_data_t       landing_record,

    // Data RAM read
    input  logic        [1:0][STORED_BITS-1:0] ram_read_data,
    output word_flags_t [1:0]                  word_bad,
    output logic        [1:0]                  data_bad,

    // Stage s2
    output logic    [1:0] s2_valid_q,
    output logic          s2_reentry_q,
    output lookup_t [1:0] s2_lookup_q,
    output way_t    [1:0] s2_way_q,
    output logic    [1:0] lane_checked,
    output logic    [1:0] lane_failed,
    output logic    [1:0] first_failed,
    output logic    [1:0] hard_failed,
    output set_t    [1:0] checked_set,

    // Results
    output record_lane_t [1:0] cache_compare_lane,
    output logic               cache_command_invalidate_done
);

  // Stage s2
  logic               s2_replay_q;
  logic               s2_error_q;
  logic               s2_retry_q;
  record_data_t       s2_landing_q;

  // Output
  logic         [1:0] lane_valid_q;
  lookup_t      [1:0] lane_lookup_q;
  logic         [1:0] lane_error_q;
  record_data_t [1:0] lane_data_q;

  // ==========================================================================
  // Data check
  // ==========================================================================

  // Check at the RAM output, beside the lane register
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      for (int word = 0; word < DATA_WORDS; word++) begin
        word_bad[port][word] = ^{
          ram_read_data[port][DATA_BITS+word],
          ram_read_data[port][word*CACHE_PARITY_WORD_BITS+:CACHE_PARITY_WORD_BITS]
        };
      end
      data_bad[port] = (word_bad[port] != '0);
    end
  end

  // ==========================================================================
  // s2 and output
  // ==========================================================================

  logic done_q;

  // A lookup answered from the RAM that fails its check is dropped and
  // retried. A retried lookup that fails again goes out with the error flag.
  assign lane_checked = s2_replay_q ? 2'b00 : s2_valid_q;
  assign lane_failed  = lane_checked & data_bad;
  assign first_failed = s2_retry_q ? 2'b00 : lane_failed;
  assign hard_failed  = s2_retry_q ? lane_failed : 2'b00;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q   <= '0;
      s2_replay_q  <= 1'b0;
      s2_retry_q   <= 1'b0;
      s2_reentry_q <= 1'b0;
      done_q       <= 1'b0;
      lane_valid_q <= '0;
    end else begin
      s2_valid_q   <= replay_s1 ? 2'b01 : (lane_lookup & hit);
      s2_replay_q  <= replay_s1;
      s2_retry_q   <= s1_retry_q;
      s2_reentry_q <= s1_reentry_q;
      done_q       <= invalidate_s1 && s1_command_q;
      lane_valid_q <= s2_valid_q & ~first_failed;
    end
  end

  always_ff @(posedge clk) begin
    if (replay_s1 || lane_lookup != 2'b00) begin
      s2_lookup_q <= s1_lookup_q;
      s2_way_q    <= hit_way;
      s2_error_q  <= replay_s1 && replay_error;
    end
    if (replay_s1) begin
      s2_landing_q <= landing_record;
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (s2_valid_q[lane]) begin
        lane_lookup_q[lane] <= s2_lookup_q[lane];
        lane_error_q[lane] <= (s2_replay_q && s2_error_q) || hard_failed[lane];
        lane_data_q[lane]   <= s2_replay_q ? s2_landing_q
                                           : record_data_t'(ram_read_data[lane][DATA_BITS-1:0]);
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      cache_compare_lane[lane].valid = lane_valid_q[lane];
      cache_compare_lane[lane].lookup = lane_lookup_q[lane];
      cache_compare_lane[lane].error = lane_error_q[lane];
      cache_compare_lane[lane].data = lane_data_q[lane];
      checked_set[lane] = s2_lookup_q[lane].record[SET_LOW+:SET_BITS];
    end
  end
  assign cache_command_invalidate_done = done_q;

endmodule
