// ============================================================================
// dmsn_bloom_scrub_checker.sv : Bloom scrub pointer and visit assertions
// ============================================================================

module dmsn_bloom_scrub_checker
  import dmsn_pkg::*;
#(
    parameter int WORDS = SEGMENT_BITS / FILTER_WORD_BITS
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  bloom_init_done,
    input logic                                  hash_bloom_valid,
    input probe_mask_t                           hash_bloom_window_valid,
    input logic                                  shadow_scrub_read,
    input logic        [FILTERS-1:0][HASHES-1:0] segment_fail_s3,

    // Scrub and repairs
    input logic                                 scrub_active,
    input logic [$clog2(WORDS)-1:0]             scrub_word,
    input logic                                 copy_check_valid,
    input logic [$clog2(WORDS)-1:0]             copy_check_word,
    input logic                                 shadow_check_valid,
    input logic [$clog2(WORDS)-1:0]             shadow_check_word,
    input logic [      FILTERS-1:0][HASHES-1:0] shadow_check_fail,
    input logic                                 repair_valid,
    input logic                                 repair_ready,
    input logic                                 scrub_pass_done
);

  localparam int WORD_ADDRESS_BITS = $clog2(WORDS);

  // A repair lands two cycles after it is taken, and a check returns two
  // cycles after its read
  localparam int REPAIR_BLIND = 4;

  typedef logic [WORD_ADDRESS_BITS-1:0] word_address_t;

  // ==========================================================================
  // Scrub pointer
  // ==========================================================================

  logic repair_accept;

  assign repair_accept = repair_valid && repair_ready;

  scrub_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_active |-> bloom_init_done);

  // Checks count toward a visit of the pointer word only when their reads
  // came after the last repair write
  logic [2:0] blind;
  logic copy_visited;
  logic shadow_visited;
  word_address_t scrub_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blind          <= '0;
      copy_visited   <= 1'b0;
      shadow_visited <= 1'b0;
      scrub_word_q   <= '0;
    end else begin
      scrub_word_q <= scrub_word;
      if (repair_accept) begin
        blind <= 3'(REPAIR_BLIND);
      end else if (blind != '0) begin
        blind <= blind - 1'b1;
      end
      if (repair_accept || scrub_word != scrub_word_q) begin
        copy_visited   <= 1'b0;
        shadow_visited <= 1'b0;
      end else if (blind == '0) begin
        copy_visited <= copy_visited || (copy_check_valid && copy_check_word == scrub_word);
        shadow_visited <= shadow_visited || (shadow_check_valid && shadow_check_word == scrub_word);
      end
    end
  end

  pointer_moves_after_visit :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_word != $past(
      scrub_word
  ) |-> $past(
      copy_visited && shadow_visited
  ));

  pointer_steps_by_one :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_word != $past(
      scrub_word
  ) |-> scrub_word == $past(
      scrub_word
  ) + 1'b1);

  pass_at_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_pass_done |=> scrub_word == '0);

  // ==========================================================================
  // Scrub visit bound
  // ==========================================================================

  // Every word counts the idle read cycles since the pointer last left it.
  // A cycle is idle when the read stage has no probe (no beat, or a beat with
  // no valid window) and the shadow ports read for the scrub. The bound ends
  // at the first failing check, because a repair waits for the write path,
  // and at the first pause of the scrub, because a paused scrub drops its
  // visit. The SymbiYosys proof has the same scope.
  localparam int VISIT_CYCLES = 5;
  localparam int VISIT_BOUND = WORDS * VISIT_CYCLES;
  localparam int VISIT_BITS = $clog2(VISIT_BOUND + 2);

  typedef logic [VISIT_BITS-1:0] visit_count_t;

  logic          scrub_idle;
  logic          scrub_failure_seen_q;
  logic          scrub_started_q;
  logic          scrub_paused_q;
  word_address_t scrub_pointer_q;
  visit_count_t  scrub_idle_count_q   [WORDS];
  logic          scrub_visit_ok;

  assign scrub_idle = scrub_active && !(hash_bloom_valid && hash_bloom_window_valid != '0)
                    && shadow_scrub_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_failure_seen_q <= 1'b0;
      scrub_started_q      <= 1'b0;
      scrub_paused_q       <= 1'b0;
      scrub_pointer_q      <= '0;
      for (int word = 0; word < WORDS; word++) begin
        scrub_idle_count_q[word] <= '0;
      end
    end else begin
      if ((copy_check_valid && segment_fail_s3 != '0)
          || (shadow_check_valid && shadow_check_fail != '0)) begin
        scrub_failure_seen_q <= 1'b1;
      end
      if (scrub_active) begin
        scrub_started_q <= 1'b1;
      end else if (scrub_started_q) begin
        scrub_paused_q <= 1'b1;
      end
      scrub_pointer_q <= scrub_word;
      for (int word = 0; word < WORDS; word++) begin
        if (scrub_pointer_q == word_address_t'(word) && scrub_word != word_address_t'(word)) begin
          scrub_idle_count_q[word] <= visit_count_t'(scrub_idle);
        end else if (scrub_idle && scrub_idle_count_q[word] != '1) begin
          scrub_idle_count_q[word] <= scrub_idle_count_q[word] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    scrub_visit_ok = 1'b1;
    for (int word = 0; word < WORDS; word++) begin
      if (scrub_idle_count_q[word] > visit_count_t'(VISIT_BOUND)) begin
        scrub_visit_ok = 1'b0;
      end
    end
  end

  bloom_scrub_visit :
  assert property (@(posedge clk) disable iff (!rst_n || scrub_failure_seen_q || scrub_paused_q)
    scrub_visit_ok);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  scrub_pass_completed :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_pass_done);

endmodule

bind dmsn_bloom dmsn_bloom_scrub_checker u_bloom_scrub_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .bloom_init_done        (bloom_init_done),
    .hash_bloom_valid       (hash_bloom_valid),
    .hash_bloom_window_valid(hash_bloom_window_valid),
    .shadow_scrub_read      (shadow_scrub_read),
    .segment_fail_s3        (segment_fail_s3),
    .scrub_active           (scrub_active),
    .scrub_word             (scrub_word),
    .copy_check_valid       (scrub_s3),
    .copy_check_word        (scrub_word_s3),
    .shadow_check_valid     (shadow_check_valid),
    .shadow_check_word      (shadow_check_word),
    .shadow_check_fail      (shadow_check_fail),
    .repair_valid           (repair_valid),
    .repair_ready           (repair_ready),
    .scrub_pass_done        (scrub_pass_done)
);
