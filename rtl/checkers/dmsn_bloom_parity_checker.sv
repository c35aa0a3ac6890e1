// ============================================================================
// dmsn_bloom_parity_checker.sv : Bloom set, repair and parity error assertions
// ============================================================================

module dmsn_bloom_parity_checker
  import dmsn_pkg::*;
#(
    parameter int WORDS = SEGMENT_BITS / FILTER_WORD_BITS
) (
    input logic          clk,
    input logic          rst_n,
    input logic          command_bloom_write_valid,
    input filter_write_t command_bloom_write,
    input logic          bloom_command_write_ready,

    // Set completions
    input logic bloom_command_set_done,
    input logic bloom_command_set_failed,

    // RAM ports
    input logic [FILTERS-1:0][            HASHES-1:0]                         segment_write_enable,
    input logic [ HASHES-1:0][     $clog2(WORDS)-1:0]                         segment_write_address,
    input logic [ HASHES-1:0][FILTER_STORED_BITS-1:0]                         segment_write_data,
    input logic [FILTERS-1:0][            HASHES-1:0][FILTER_STORED_BITS-1:0] shadow_a_read_data,
    input logic [FILTERS-1:0][            HASHES-1:0][FILTER_STORED_BITS-1:0] shadow_b_read_data,
    input logic [FILTERS-1:0][            HASHES-1:0]                         segment_fail_s3,

    // Scrub and repairs
    input logic           [$clog2(WORDS)-1:0]             scrub_word,
    input logic                                           copy_check_valid,
    input logic           [$clog2(WORDS)-1:0]             copy_check_word,
    input logic                                           shadow_check_valid,
    input logic           [$clog2(WORDS)-1:0]             shadow_check_word,
    input logic           [      FILTERS-1:0][HASHES-1:0] shadow_check_fail,
    input logic                                           repair_valid,
    input logic                                           repair_ready,
    input filter_t                                        repair_filter,
    input logic           [       HASHES-1:0]             repair_segments,
    input logic                                           repair_result_valid,
    input logic           [       HASHES-1:0]             repair_result_hard,
    input logic                                           scrub_hard_valid,
    input filter_t                                        scrub_hard_filter,
    input logic           [       HASHES-1:0]             scrub_hard_segments,
    input counter_steps_t                                 bloom_counts,
    input causes_t                                        bloom_causes,
    input parity_event_t                                  bloom_regs_parity_event
);

  localparam int WORD_ADDRESS_BITS = $clog2(WORDS);

  // A repair lands two cycles after it is taken, and a check returns two
  // cycles after its read
  localparam int REPAIR_BLIND = 4;

  typedef logic [WORD_ADDRESS_BITS-1:0] word_address_t;

  // ==========================================================================
  // Set accepts
  // ==========================================================================

  logic write_accept;
  logic set_accept;

  assign write_accept = command_bloom_write_valid && bloom_command_write_ready;
  assign set_accept   = write_accept && (command_bloom_write.op == FILTER_SET);

  // ==========================================================================
  // Ghost of sets and repairs
  // ==========================================================================

  // The write path's checker holds the same ghost against the words written
  logic repair_accept;
  logic ghost_valid_s1;
  logic ghost_repair_s1;
  filter_t ghost_filter_s1;
  word_address_t [HASHES-1:0] ghost_word_s1;
  logic [HASHES-1:0] ghost_mask_s1;

  logic ghost_valid_s2;
  logic ghost_repair_s2;
  filter_t ghost_filter_s2;
  word_address_t [HASHES-1:0] ghost_word_s2;
  logic [HASHES-1:0] ghost_mask_s2;
  logic [HASHES-1:0] ghost_lost_s2;
  logic [HASHES-1:0][FILTER_STORED_BITS-1:0] ghost_data_s2;
  logic [HASHES-1:0] ghost_from_a_s2;
  logic [HASHES-1:0] ghost_from_b_s2;

  logic ghost_set_lost;
  logic [HASHES-1:0] ghost_written;

  assign repair_accept = repair_valid && repair_ready;

  dmsn_bloom_parity_ghost #(
      .WORDS(WORDS)
  ) u_ghost (
      .clk                  (clk),
      .rst_n                (rst_n),
      .set_accept           (set_accept),
      .command_bloom_write  (command_bloom_write),
      .repair_accept        (repair_accept),
      .repair_filter        (repair_filter),
      .repair_segments      (repair_segments),
      .scrub_word           (scrub_word),
      .segment_write_enable (segment_write_enable),
      .segment_write_address(segment_write_address),
      .segment_write_data   (segment_write_data),
      .shadow_a_read_data   (shadow_a_read_data),
      .shadow_b_read_data   (shadow_b_read_data),
      .ghost_valid_s1       (ghost_valid_s1),
      .ghost_repair_s1      (ghost_repair_s1),
      .ghost_filter_s1      (ghost_filter_s1),
      .ghost_word_s1        (ghost_word_s1),
      .ghost_mask_s1        (ghost_mask_s1),
      .ghost_valid_s2       (ghost_valid_s2),
      .ghost_repair_s2      (ghost_repair_s2),
      .ghost_filter_s2      (ghost_filter_s2),
      .ghost_word_s2        (ghost_word_s2),
      .ghost_mask_s2        (ghost_mask_s2),
      .ghost_lost_s2        (ghost_lost_s2),
      .ghost_data_s2        (ghost_data_s2),
      .ghost_from_a_s2      (ghost_from_a_s2),
      .ghost_from_b_s2      (ghost_from_b_s2),
      .ghost_set_lost       (ghost_set_lost),
      .ghost_written        (ghost_written)
  );

  // The words written are checked by the write path's checker
  wire ghost_unused;
  assign ghost_unused = ^ghost_data_s2;

  set_failed_on_lost_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    bloom_command_set_done |-> bloom_command_set_failed == ghost_set_lost);

  set_done_two_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) set_accept |-> ##2 bloom_command_set_done);

  set_done_only_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) bloom_command_set_done |-> $past(
      set_accept, 2
  ));

  set_failed_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    bloom_command_set_failed |-> bloom_command_set_done);

  // ==========================================================================
  // Repairs
  // ==========================================================================

  repair_not_with_set :
  assert property (@(posedge clk) disable iff (!rst_n) repair_accept |-> !set_accept);

  // Blind window after a repair
  logic [2:0] blind;
  word_address_t scrub_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blind        <= '0;
      scrub_word_q <= '0;
    end else begin
      scrub_word_q <= scrub_word;
      if (repair_accept) begin
        blind <= 3'(REPAIR_BLIND);
      end else if (blind != '0) begin
        blind <= blind - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Counters and parity events
  // ==========================================================================

  logic parity_counted;

  assign parity_counted = bloom_counts[COUNT_PROBE_PARITY] != '0
                        || bloom_counts[COUNT_FILTER_REPAIRS] != '0
                        || bloom_counts[COUNT_FILTER_HARD] != '0;

  causes_follow_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    bloom_causes[CAUSE_PARITY_CORRECTED] == (bloom_counts[COUNT_FILTER_REPAIRS] != '0)
    && bloom_causes[CAUSE_PARITY_HARD] == (bloom_counts[COUNT_FILTER_HARD] != '0));

  event_with_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    bloom_regs_parity_event.valid == parity_counted);

  // ==========================================================================
  // Hard errors
  // ==========================================================================

  // The ghost gives the sets and repairs that lose a segment, and the scrub
  // gives the segments failing again after their repair. A set counts once
  // in FILTER_HARD and the others once a segment. The event of the next
  // cycle must be one of them, which is stricter than the interface, where
  // the choice among one cycle's events is free.
  localparam int SEGMENT_INDEX_BITS = $clog2(HASHES);

  typedef logic [SEGMENT_INDEX_BITS-1:0] segment_t;
  typedef logic [PARITY_LOCATION_BITS-1:0] location_t;
  typedef logic [FILTERS-1:0][HASHES-1:0] segment_flags_t;
  typedef logic [COUNT_STEP_BITS-1:0] step_t;

  function automatic location_t location_of(input filter_t filter, input segment_t segment,
                                            input word_address_t word);
    location_t location;
    location        = '0;
    location[13:10] = 4'(filter);
    location[9:7]   = 3'(segment);
    location[6:0]   = 7'(word);
    return location;
  endfunction

  function automatic step_t segments_in(input logic [HASHES-1:0] mask);
    step_t count;
    count = '0;
    for (int segment = 0; segment < HASHES; segment++) begin
      count += step_t'(mask[segment]);
    end
    return count;
  endfunction

  logic set_hard;
  logic repair_hard;
  location_t set_hard_location;
  step_t hard_step;

  always_comb begin
    set_hard = ghost_set_lost;
    repair_hard = ghost_valid_s2 && ghost_repair_s2 && ghost_lost_s2 != '0;
    set_hard_location = '0;
    for (int segment = HASHES - 1; segment >= 0; segment--) begin
      if (ghost_lost_s2[segment]) begin
        set_hard_location =
            location_of(ghost_filter_s2, segment_t'(segment), ghost_word_s2[segment]);
      end
    end
    hard_step = step_t'(set_hard);
    if (repair_hard) begin
      hard_step += segments_in(ghost_lost_s2);
    end
    if (scrub_hard_valid) begin
      hard_step += segments_in(scrub_hard_segments);
    end
  end

  // Hard errors of the previous cycle
  logic                       set_hard_q;
  location_t                  set_hard_location_q;
  logic                       repair_hard_q;
  filter_t                    repair_hard_filter_q;
  logic          [HASHES-1:0] repair_hard_segments_q;
  word_address_t [HASHES-1:0] repair_hard_word_q;
  logic                       again_hard_q;
  filter_t                    again_hard_filter_q;
  logic          [HASHES-1:0] again_hard_segments_q;
  word_address_t              again_hard_word_q;
  step_t                      hard_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_hard_q    <= 1'b0;
      repair_hard_q <= 1'b0;
      again_hard_q  <= 1'b0;
      hard_step_q   <= '0;
    end else begin
      set_hard_q    <= set_hard;
      repair_hard_q <= repair_hard;
      again_hard_q  <= scrub_hard_valid;
      hard_step_q   <= hard_step;
    end
  end

  always_ff @(posedge clk) begin
    set_hard_location_q    <= set_hard_location;
    repair_hard_filter_q   <= ghost_filter_s2;
    repair_hard_segments_q <= ghost_lost_s2;
    repair_hard_word_q     <= ghost_word_s2;
    again_hard_filter_q    <= scrub_hard_filter;
    again_hard_segments_q  <= scrub_hard_segments;
    again_hard_word_q      <= scrub_word;
  end

  // Logged event and the location it names
  parity_event_t logged;
  segment_t      logged_segment;
  logic          logged_hard;
  logic          repair_hard_match;
  logic          again_hard_match;

  always_comb begin
    logged = bloom_regs_parity_event;
    logged_segment = logged.location[9:7];
    logged_hard = logged.valid && logged.kind inside {PARITY_HARD, PARITY_ON_SET};
    repair_hard_match = repair_hard_q && repair_hard_segments_q[logged_segment]
        && logged.location == location_of(repair_hard_filter_q, logged_segment,
                                          repair_hard_word_q[logged_segment]);
    again_hard_match = again_hard_q && again_hard_segments_q[logged_segment]
        && logged.location == location_of(again_hard_filter_q, logged_segment, again_hard_word_q);
  end

  filter_hard_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    bloom_counts[COUNT_FILTER_HARD] == hard_step_q);

  hard_error_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
    set_hard_q || repair_hard_q || again_hard_q |-> logged_hard);

  set_hard_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
    logged.valid && logged.kind == PARITY_ON_SET |->
      set_hard_q && logged.array == PARITY_SHADOW && logged.location == set_hard_location_q);

  repair_hard_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
    logged.valid && logged.kind == PARITY_HARD && logged.array == PARITY_SHADOW
      |-> repair_hard_match);

  again_hard_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
    logged.valid && logged.kind == PARITY_HARD && logged.array != PARITY_SHADOW |->
      logged.array == PARITY_FILTER && again_hard_match);

  // A segment is hard after its repair only when a repair wrote it at the
  // pointer word and a later check of the word failed in it. Checks whose
  // reads came before the last repair write are blind.
  segment_flags_t repaired_here_q;
  segment_flags_t failed_again_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repaired_here_q <= '0;
      failed_again_q  <= '0;
    end else if (scrub_word != scrub_word_q) begin
      repaired_here_q <= '0;
      failed_again_q  <= '0;
    end else begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        for (int segment = 0; segment < HASHES; segment++) begin
          if (ghost_written[segment] && ghost_repair_s2
              && ghost_filter_s2 == filter_t'(filter)) begin
            repaired_here_q[filter][segment] <= 1'b1;
          end
          if (repaired_here_q[filter][segment] && blind == '0
              && ((copy_check_valid && copy_check_word == scrub_word
                   && segment_fail_s3[filter][segment])
                  || (shadow_check_valid && shadow_check_word == scrub_word
                      && shadow_check_fail[filter][segment]))) begin
            failed_again_q[filter][segment] <= 1'b1;
          end
        end
      end
    end
  end

  hard_after_own_repair :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_hard_valid |-> (scrub_hard_segments & ~failed_again_q[scrub_hard_filter]) == '0);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  repair_from_shadow_a :
  cover property (@(posedge clk) disable iff (!rst_n)
    ghost_valid_s2 && ghost_repair_s2 && (ghost_mask_s2 & ghost_from_a_s2) != '0);

  repair_from_shadow_b :
  cover property (@(posedge clk) disable iff (!rst_n)
    ghost_valid_s2 && ghost_repair_s2 && (ghost_mask_s2 & ghost_from_b_s2) != '0);

  hard_both_shadows :
  cover property (@(posedge clk) disable iff (!rst_n)
    repair_result_valid && repair_result_hard != '0);

  hard_after_repair :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_hard_valid);

  set_failed :
  cover property (@(posedge clk) disable iff (!rst_n) bloom_command_set_failed);

  // A set and a repair of one word follow each other through the pipeline
  logic repair_meets_set;

  always_comb begin
    repair_meets_set = 1'b0;
    for (int segment = 0; segment < HASHES; segment++) begin
      if (ghost_valid_s1 && ghost_valid_s2 && ghost_repair_s1 != ghost_repair_s2
          && ghost_filter_s1 == ghost_filter_s2 && ghost_mask_s1[segment]
          && ghost_mask_s2[segment] && ghost_word_s1[segment] == ghost_word_s2[segment]) begin
        repair_meets_set = 1'b1;
      end
    end
  end

  repair_and_set_same_word :
  cover property (@(posedge clk) disable iff (!rst_n) repair_meets_set);

  set_hard_logged_once :
  cover property (@(posedge clk) disable iff (!rst_n)
    set_hard_q && logged.valid && logged.kind == PARITY_ON_SET);

  repair_hard_logged_here :
  cover property (@(posedge clk) disable iff (!rst_n)
    repair_hard_q && logged.valid && logged.kind == PARITY_HARD && repair_hard_match);

  again_hard_logged_here :
  cover property (@(posedge clk) disable iff (!rst_n)
    again_hard_q && logged.valid && logged.kind == PARITY_HARD && again_hard_match);

  filter_hard_step :
  cover property (@(posedge clk) disable iff (!rst_n)
    hard_step_q != '0 && bloom_counts[COUNT_FILTER_HARD] == hard_step_q);

  hard_after_checked_repair :
  cover property (@(posedge clk) disable iff (!rst_n)
    scrub_hard_valid && (scrub_hard_segments & failed_again_q[scrub_hard_filter]) != '0);

  // ==========================================================================
  // Reset covers
  // ==========================================================================

  // This takes no disable iff, because the reset itself is the event. Reset
  // is asserted between two clock edges, so the sequence holds when the last
  // edge before it saw the repair write under way. The first edge after
  // power-on always samples rst_n low, so a random start state is never
  // counted.
  reset_during_repair_write :
  cover property (@(posedge clk)
    rst_n && ((ghost_valid_s1 && ghost_repair_s1) || (ghost_valid_s2 && ghost_repair_s2))
    ##1 !rst_n);

endmodule

bind dmsn_bloom dmsn_bloom_parity_checker u_bloom_parity_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .command_bloom_write_valid(command_bloom_write_valid),
    .command_bloom_write      (command_bloom_write),
    .bloom_command_write_ready(bloom_command_write_ready),
    .bloom_command_set_done   (bloom_command_set_done),
    .bloom_command_set_failed (bloom_command_set_failed),
    .segment_write_enable     (segment_write_enable),
    .segment_write_address    (segment_write_address),
    .segment_write_data       (segment_write_data),
    .shadow_a_read_data       (shadow_a_read_data),
    .shadow_b_read_data       (shadow_b_read_data),
    .segment_fail_s3          (segment_fail_s3),
    .scrub_word               (scrub_word),
    .copy_check_valid         (scrub_s3),
    .copy_check_word          (scrub_word_s3),
    .shadow_check_valid       (shadow_check_valid),
    .shadow_check_word        (shadow_check_word),
    .shadow_check_fail        (shadow_check_fail),
    .repair_valid             (repair_valid),
    .repair_ready             (repair_ready),
    .repair_filter            (repair_filter),
    .repair_segments          (repair_segments),
    .repair_result_valid      (repair_result_valid),
    .repair_result_hard       (repair_result_hard),
    .scrub_hard_valid         (scrub_hard_valid),
    .scrub_hard_filter        (scrub_hard_filter),
    .scrub_hard_segments      (scrub_hard_segments),
    .bloom_counts             (bloom_counts),
    .bloom_causes             (bloom_causes),
    .bloom_regs_parity_event  (bloom_regs_parity_event)
);
