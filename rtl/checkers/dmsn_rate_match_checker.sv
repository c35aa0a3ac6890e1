// ============================================================================
// dmsn_rate_match_checker.sv : report charge bookkeeping assertions
// ============================================================================

module dmsn_rate_match_checker
  import dmsn_pkg::*;
#(
    parameter int DEBT_BITS    = 1,
    parameter int CHARGE_BITS  = 1,
    parameter int PENDING_BITS = 1,
    parameter int CHARGE_SLOTS = 1,
    parameter int COUNT_BITS   = 1
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [   DEBT_BITS-1:0]                  debt_q,
    input logic [             1:0]                  pending_count_q,
    input logic [PENDING_BITS-1:0]                  pending_paid_q,
    input tag_t                                     head_q,
    input tag_t                                     next_q,
    input logic [  COUNT_BITS-1:0]                  record_count_q,
    input logic [ CHARGE_BITS-1:0]                  head_paid_q,
    input logic [CHARGE_SLOTS-1:0][CHARGE_BITS-1:0] charge_q,
    input logic                                     accept,
    input logic                                     accept_last,
    input logic                                     last_s3_valid,
    input logic                                     create,
    input logic                                     lower_hit,
    input logic                                     settle_hit,
    input logic                                     lower_at_head,
    input logic                                     settle_at_head,
    input logic                                     collector_ingress_lower,
    input tag_t                                     collector_ingress_lower_tag,
    input logic                                     release_ingress_settle_valid,
    input tag_t                                     release_ingress_settle_tag,
    input logic                                     within_allowance
);

  localparam int CHARGE_SLOT_BITS = $clog2(CHARGE_SLOTS);
  localparam int SUM_BITS = DEBT_BITS + CHARGE_SLOT_BITS + 2;
  localparam logic [SUM_BITS-1:0] FULL_SUM = SUM_BITS'(unsigned'(REPORT_BEATS_MAX));
  localparam logic [DEBT_BITS-1:0] DEBT_LIMIT = DEBT_BITS'(unsigned'(MISS_ALLOWANCE + REPORT_BEATS_MAX));
  localparam logic [DEBT_BITS-1:0] ALLOWANCE = DEBT_BITS'(unsigned'(OUTPUT_ALLOWANCE));
  localparam logic [COUNT_BITS-1:0] SLOT_LIMIT = COUNT_BITS'(unsigned'(CHARGE_SLOTS));
  localparam logic [PENDING_BITS-1:0] FULL_PENDING = PENDING_BITS'(unsigned'(REPORT_BEATS_MAX));
  localparam logic [CHARGE_BITS-1:0] FULL_CHARGE = CHARGE_BITS'(unsigned'(REPORT_BEATS_MAX));

  // Unpaid charges recounted from the records and the pending charges
  logic [SUM_BITS-1:0] recount;

  always_comb begin
    tag_t tag;
    recount = SUM_BITS'(pending_count_q) * FULL_SUM - SUM_BITS'(pending_paid_q);
    for (int index = 0; index < CHARGE_SLOTS; index++) begin
      tag = head_q + tag_t'(unsigned'(index));
      if (COUNT_BITS'(unsigned'(index)) < record_count_q) begin
        if (index == 0) begin
          recount += (charge_q[tag[CHARGE_SLOT_BITS-1:0]] > head_paid_q)
                   ? SUM_BITS'(charge_q[tag[CHARGE_SLOT_BITS-1:0]] - head_paid_q) : '0;
        end else begin
          recount += SUM_BITS'(charge_q[tag[CHARGE_SLOT_BITS-1:0]]);
        end
      end
    end
  end

  debt_is_unpaid_sum :
  assert property (@(posedge clk) disable iff (!rst_n) SUM_BITS'(debt_q) == recount);

  debt_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) debt_q <= DEBT_LIMIT);

  records_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) record_count_q < SLOT_LIMIT);

  window_ends_at_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    COUNT_BITS'(tag_t'(next_q - head_q)) == record_count_q);

  pending_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pending_count_q <= 2'd2)
    && (PENDING_BITS'(pending_paid_q) <= PENDING_BITS'(pending_count_q) * FULL_PENDING));

  // Pending charges are repaid only while no older charge is unpaid
  pending_paid_only_when_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    (record_count_q != '0) |-> (pending_paid_q == '0));

  head_not_paid :
  assert property (@(posedge clk) disable iff (!rst_n)
    (record_count_q != '0) |-> (charge_q[head_q[CHARGE_SLOT_BITS-1:0]] > head_paid_q));

  // Each charge is lowered or settled once, while still full
  event_on_full_charge :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lower_hit && !lower_at_head |-> charge_q[collector_ingress_lower_tag[CHARGE_SLOT_BITS-1:0]]
                                     == FULL_CHARGE)
    and (settle_hit && !settle_at_head
         |-> charge_q[release_ingress_settle_tag[CHARGE_SLOT_BITS-1:0]] == FULL_CHARGE));

  one_event_per_charge :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(lower_hit && settle_hit && (collector_ingress_lower_tag == release_ingress_settle_tag)));

  accept_within_allowance :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> within_allowance);

  // Cover points
  lowered_at_head :
  cover property (@(posedge clk) disable iff (!rst_n) lower_at_head);

  settled_at_head :
  cover property (@(posedge clk) disable iff (!rst_n) settle_at_head);

  lowered_after_paid :
  cover property (@(posedge clk) disable iff (!rst_n) collector_ingress_lower && !lower_hit);

  settled_after_paid :
  cover property (@(posedge clk) disable iff (!rst_n) release_ingress_settle_valid && !settle_hit);

  two_pending :
  cover property (@(posedge clk) disable iff (!rst_n) pending_count_q == 2'd2);

  pending_repaid :
  cover property (@(posedge clk) disable iff (!rst_n) last_s3_valid && (pending_paid_q != '0));

  accept_in_miss_allowance :
  cover property (@(posedge clk) disable iff (!rst_n) accept && accept_last && (debt_q > ALLOWANCE));

  accept_with_unpaid :
  cover property (@(posedge clk) disable iff (!rst_n) accept && accept_last && (debt_q != '0));

endmodule

bind dmsn_rate_match dmsn_rate_match_checker #(
    .DEBT_BITS   (DEBT_BITS),
    .CHARGE_BITS (CHARGE_BITS),
    .PENDING_BITS(PENDING_BITS),
    .CHARGE_SLOTS(CHARGE_SLOTS),
    .COUNT_BITS  (COUNT_BITS)
) u_rate_match_checker (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .debt_q                      (debt_q),
    .pending_count_q             (pending_count_q),
    .pending_paid_q              (pending_paid_q),
    .head_q                      (head_q),
    .next_q                      (next_q),
    .record_count_q              (record_count_q),
    .head_paid_q                 (head_paid_q),
    .charge_q                    (charge_q),
    .accept                      (accept),
    .accept_last                 (accept_last),
    .last_s3_valid               (last_s3_valid),
    .create                      (create),
    .lower_hit                   (lower_hit),
    .settle_hit                  (settle_hit),
    .lower_at_head               (lower_at_head),
    .settle_at_head              (settle_at_head),
    .collector_ingress_lower     (collector_ingress_lower),
    .collector_ingress_lower_tag (collector_ingress_lower_tag),
    .release_ingress_settle_valid(release_ingress_settle_valid),
    .release_ingress_settle_tag  (release_ingress_settle_tag),
    .within_allowance            (within_allowance)
);
