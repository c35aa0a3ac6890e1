// ============================================================================
// dmsn_bloom_scrub.sv : filter scrub pointer, visits and repair requests
// ============================================================================

// SETTLE_CYCLES must cover the cycles from the last repair accept to the
// first check whose read saw the repaired word, less the repair walk's own
// cycle, or a stale check would pass a repaired word or fail it as hard.
module dmsn_bloom_scrub #(
    parameter int FILTER_COUNT      = 9,
    parameter int SEGMENTS          = 8,
    parameter int WORD_ADDRESS_BITS = 7,
    parameter int SETTLE_CYCLES     = 4
) (
    input logic clk,
    input logic rst_n,
    input logic scrub_enable,
    input logic init_done,

    // Scrub reads at the pointer word
    output logic                         scrub_active,
    output logic [WORD_ADDRESS_BITS-1:0] scrub_word,

    // Checked words, one flag per filter segment
    input logic                                       copy_check_valid,
    input logic [WORD_ADDRESS_BITS-1:0]               copy_check_word,
    input logic [     FILTER_COUNT-1:0][SEGMENTS-1:0] copy_check_fail,
    input logic                                       shadow_check_valid,
    input logic [WORD_ADDRESS_BITS-1:0]               shadow_check_word,
    input logic [     FILTER_COUNT-1:0][SEGMENTS-1:0] shadow_check_fail,

    input logic [FILTER_COUNT-1:0] filter_clearing,

    // Repairs, one filter at a time
    output logic                            repair_valid,
    output logic [$clog2(FILTER_COUNT)-1:0] repair_filter,
    output logic [            SEGMENTS-1:0] repair_segments,
    output logic [            SEGMENTS-1:0] repair_copy_failed,
    input  logic                            repair_ready,
    input  logic                            repair_result_valid,
    input  logic [$clog2(FILTER_COUNT)-1:0] repair_result_filter,
    input  logic [            SEGMENTS-1:0] repair_result_hard,

    // Segments failing again after their repair, and completed passes
    output logic                            scrub_hard_valid,
    output logic [$clog2(FILTER_COUNT)-1:0] scrub_hard_filter,
    output logic [            SEGMENTS-1:0] scrub_hard_segments,
    output logic                            scrub_pass_done
);

  localparam int FILTER_INDEX_BITS = $clog2(FILTER_COUNT);
  localparam int SETTLE_BITS = $clog2(SETTLE_CYCLES + 1);

  typedef logic [WORD_ADDRESS_BITS-1:0] word_address_t;
  typedef logic [FILTER_INDEX_BITS-1:0] filter_index_t;
  typedef logic [SEGMENTS-1:0] segment_mask_t;
  typedef logic [FILTER_COUNT-1:0][SEGMENTS-1:0] segment_flags_t;

  typedef enum logic [1:0] {
    SCRUB_VISIT  = 2'd0,
    SCRUB_REPAIR = 2'd1,
    SCRUB_WAIT   = 2'd2,
    SCRUB_SETTLE = 2'd3
  } state_e;

  state_e state;
  word_address_t pointer;
  logic copy_seen;
  logic shadow_seen;
  segment_flags_t copy_failed;
  segment_flags_t shadow_failed;
  segment_flags_t repaired;
  segment_flags_t hard;
  segment_flags_t repair_left;
  segment_flags_t again_left;
  logic [FILTER_COUNT-1:0] deferred;
  logic [SETTLE_BITS-1:0] settle_count;

  assign scrub_active = scrub_enable && init_done;
  assign scrub_word   = pointer;

  // ==========================================================================
  // Visit
  // ==========================================================================

  logic copy_take;
  logic shadow_take;
  logic visit_done;
  logic visit_clean;
  logic pointer_move;
  segment_flags_t failing;

  assign copy_take = state == SCRUB_VISIT && scrub_active && copy_check_valid && !copy_seen
                   && copy_check_word == pointer;
  assign shadow_take = state == SCRUB_VISIT && scrub_active && shadow_check_valid
                     && !shadow_seen && shadow_check_word == pointer;
  assign visit_done = state == SCRUB_VISIT && scrub_active && copy_seen && shadow_seen;

  // Hard errors already logged at this word do not hold the pointer
  assign failing = (copy_failed | shadow_failed) & ~hard;
  assign visit_clean = (failing == '0);
  assign pointer_move = visit_done && visit_clean;
  assign scrub_pass_done = pointer_move && (pointer == word_address_t'('1));

  // ==========================================================================
  // Repair walk
  // ==========================================================================

  // The lowest filter with work left is served, and its one-hot select
  // reads its flags
  logic [FILTER_COUNT-1:0] filter_pending;
  logic [FILTER_COUNT-1:0] select;
  logic any_pending;
  filter_index_t current;
  segment_mask_t current_again;
  segment_mask_t current_repair;
  segment_mask_t current_copy_failed;
  logic current_clearing;
  logic walk;

  always_comb begin
    current = '0;
    select  = '0;
    for (int filter = FILTER_COUNT - 1; filter >= 0; filter--) begin
      filter_pending[filter] = (repair_left[filter] | again_left[filter]) != '0;
      if (filter_pending[filter]) begin
        current = filter_index_t'(filter);
        select = '0;
        select[filter] = 1'b1;
      end
    end
    any_pending         = (filter_pending != '0);
    current_again       = '0;
    current_repair      = '0;
    current_copy_failed = '0;
    current_clearing    = 1'b0;
    for (int filter = 0; filter < FILTER_COUNT; filter++) begin
      current_again |= {SEGMENTS{select[filter]}} & again_left[filter];
      current_repair |= {SEGMENTS{select[filter]}} & repair_left[filter];
      current_copy_failed |= {SEGMENTS{select[filter]}} & copy_failed[filter];
      current_clearing |= select[filter] && filter_clearing[filter];
    end
  end

  assign walk                = state == SCRUB_REPAIR && scrub_active && any_pending;

  // Hard errors of a filter go out before its repair
  assign scrub_hard_valid    = walk && (current_again != '0);
  assign scrub_hard_filter   = current;
  assign scrub_hard_segments = current_again;

  assign repair_valid        = walk && (current_again == '0) && !current_clearing;
  assign repair_filter       = current;
  assign repair_segments     = current_repair;
  assign repair_copy_failed  = current_repair & current_copy_failed;

  // ==========================================================================
  // State
  // ==========================================================================

  state_e state_next;
  word_address_t pointer_next;
  logic copy_seen_next;
  logic shadow_seen_next;
  segment_flags_t copy_failed_next;
  segment_flags_t shadow_failed_next;
  segment_flags_t repaired_next;
  segment_flags_t hard_next;
  segment_flags_t repair_left_next;
  segment_flags_t again_left_next;
  logic [FILTER_COUNT-1:0] deferred_next;
  logic [SETTLE_BITS-1:0] settle_next;

  always_comb begin
    state_next         = state;
    pointer_next       = pointer;
    copy_seen_next     = copy_seen;
    shadow_seen_next   = shadow_seen;
    copy_failed_next   = copy_failed;
    shadow_failed_next = shadow_failed;
    repaired_next      = repaired;
    hard_next          = hard;
    repair_left_next   = repair_left;
    again_left_next    = again_left;
    deferred_next      = deferred;
    settle_next        = settle_count;

    // A repair that lost a segment to two failed shadows logged it as hard
    for (int filter = 0; filter < FILTER_COUNT; filter++) begin
      if (repair_result_valid && repair_result_filter == filter_index_t'(filter)) begin
        hard_next[filter]     = hard[filter] | repair_result_hard;
        repaired_next[filter] = repaired[filter] & ~repair_result_hard;
      end
    end

    case (state)
      SCRUB_VISIT: begin
        if (!scrub_active) begin
          copy_seen_next   = 1'b0;
          shadow_seen_next = 1'b0;
        end
        if (copy_take) begin
          copy_seen_next   = 1'b1;
          copy_failed_next = copy_check_fail;
        end
        if (shadow_take) begin
          shadow_seen_next   = 1'b1;
          shadow_failed_next = shadow_check_fail;
        end
        if (visit_done) begin
          copy_seen_next   = 1'b0;
          shadow_seen_next = 1'b0;
          if (visit_clean) begin
            pointer_next  = pointer + word_address_t'(1);
            hard_next     = '0;
            repaired_next = '0;
          end else begin
            // A segment failing in the visit right after its own repair is
            // hard, and the others are repaired
            again_left_next  = failing & repaired;
            repair_left_next = failing & ~repaired;
            hard_next        = hard_next | (failing & repaired);
            repaired_next    = '0;
            state_next       = SCRUB_REPAIR;
          end
        end
      end

      SCRUB_REPAIR: begin
        if (scrub_active) begin
          if (!any_pending) begin
            state_next  = (deferred != '0) ? SCRUB_WAIT : SCRUB_SETTLE;
            settle_next = SETTLE_BITS'(SETTLE_CYCLES);
          end else begin
            for (int filter = 0; filter < FILTER_COUNT; filter++) begin
              if (select[filter] && current_again != '0) begin
                again_left_next[filter] = '0;
              end else if (select[filter] && current_clearing) begin
                deferred_next[filter]    = 1'b1;
                repair_left_next[filter] = '0;
              end else if (select[filter] && repair_ready) begin
                repair_left_next[filter] = '0;
                repaired_next[filter]    = repaired_next[filter] | current_repair;
              end
            end
          end
        end
      end

      // The word is read again only once the clears of the deferred filters end
      SCRUB_WAIT: begin
        if ((deferred & filter_clearing) == '0) begin
          deferred_next = '0;
          state_next    = SCRUB_SETTLE;
          settle_next   = SETTLE_BITS'(SETTLE_CYCLES);
        end
      end

      SCRUB_SETTLE: begin
        if (settle_count == '0) begin
          state_next = SCRUB_VISIT;
        end else begin
          settle_next = settle_count - 1'b1;
        end
      end

      default: begin
        state_next = SCRUB_VISIT;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= SCRUB_VISIT;
      pointer       <= '0;
      copy_seen     <= 1'b0;
      shadow_seen   <= 1'b0;
      copy_failed   <= '0;
      shadow_failed <= '0;
      repaired      <= '0;
      hard          <= '0;
      repair_left   <= '0;
      again_left    <= '0;
      deferred      <= '0;
      settle_count  <= '0;
    end else begin
      state         <= state_next;
      pointer       <= pointer_next;
      copy_seen     <= copy_seen_next;
      shadow_seen   <= shadow_seen_next;
      copy_failed   <= copy_failed_next;
      shadow_failed <= shadow_failed_next;
      repaired      <= repaired_next;
      hard          <= hard_next;
      repair_left   <= repair_left_next;
      again_left    <= again_left_next;
      deferred      <= deferred_next;
      settle_count  <= settle_next;
    end
  end

endmodule
