// ============================================================================
// dmsn_police_checker.sv : head beat levels of candidate policing
// ============================================================================

module dmsn_police_checker
  import dmsn_pkg::*;
#(
    parameter int HIT_BITS = BEAT_BYTES * CLASSES
) (
    input logic          clk,
    input logic          rst_n,
    input logic          beat_keep,
    input police_mode_e  beat_mode,
    input logic          head_load,
    input logic          head_valid,
    input logic          emit_candidate,
    input logic          head_spend,
    input logic          blocked,
    input logic          head_charged,
    input logic          head_drop,
    input police_level_t level,
    input police_level_t next_cap,
    input police_mode_e  next_mode,
    input logic          next_start,
    input logic          next_fresh,
    input logic          next_follow,
    input police_level_t write_pending
);

  // ==========================================================================
  // Head beat against its level
  // ==========================================================================

  // Candidates of the head beat against the whole part of its level as loaded
  localparam int WHOLE_BITS = POLICE_BURST_BITS;
  localparam int SPENT_BITS = $clog2(HIT_BITS + 1);

  typedef logic [WHOLE_BITS-1:0] whole_t;
  typedef logic [SPENT_BITS-1:0] spent_t;

  logic          head_first_q;
  whole_t        budget_q;
  whole_t        budget;
  spent_t        spent_q;
  police_level_t cap_q;

  assign budget = head_first_q ? level[POLICE_LEVEL_BITS-1-:WHOLE_BITS] : budget_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_first_q <= 1'b0;
      spent_q      <= '0;
    end else begin
      head_first_q <= head_load;
      if (head_load) begin
        spent_q <= '0;
      end else if (emit_candidate && head_spend) begin
        spent_q <= spent_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_first_q) begin
      budget_q <= budget;
    end
    if (head_load) begin
      cap_q <= next_cap;
    end
  end

  police_within_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && head_spend && emit_candidate |-> WHOLE_BITS'(spent_q) < budget);

  police_dropped_mode_silent :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && head_drop |-> !emit_candidate);

  police_level_within_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && head_charged |-> level <= cap_q);

  // The collector checker takes a blocked beat that spends nothing as a
  // dropped one
  blocked_without_spend :
  assert property (@(posedge clk) disable iff (!rst_n) !head_spend |-> blocked == head_drop);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  police_refill_across_beats :
  cover property (@(posedge clk) disable iff (!rst_n)
    beat_keep && beat_mode == POLICE_CHARGED && write_pending != '0);

  police_group_forward :
  cover property (@(posedge clk) disable iff (!rst_n)
    head_load && head_valid && next_mode == POLICE_CHARGED && next_start && next_follow
    && !next_fresh);

  police_fresh_start :
  cover property (@(posedge clk) disable iff (!rst_n)
    head_load && next_mode == POLICE_CHARGED && next_fresh);

  police_failing_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
    head_charged && !head_spend && emit_candidate
    && level[POLICE_LEVEL_BITS-1-:WHOLE_BITS] == '0);

endmodule

bind dmsn_police dmsn_police_checker #(
    .HIT_BITS(HIT_BITS)
) u_police_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .beat_keep     (beat_keep),
    .beat_mode     (beat_police.mode),
    .head_load     (head_load),
    .head_valid    (head_valid),
    .emit_candidate(emit_candidate),
    .head_spend    (head_spend),
    .blocked       (blocked),
    .head_charged  (head_charged_q),
    .head_drop     (head_drop_q),
    .level         (level_q),
    .next_cap      (cap),
    .next_mode     (next_entry.mode),
    .next_start    (next_entry.start),
    .next_fresh    (next_entry.fresh),
    .next_follow   (follow),
    .write_pending (pending_q)
);
