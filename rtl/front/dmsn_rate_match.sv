// ============================================================================
// dmsn_rate_match.sv : report charges against the output allowance
// ============================================================================

module dmsn_rate_match
  import dmsn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Acceptance at ingress stage 0
    input logic accept,
    input logic accept_last,

    // Last beats at ingress stage 3
    input logic last_s3_valid,
    input logic last_s3_divert,

    // Record fills in flight
    input logic cache_ingress_fill_pending,

    // Lowered and settled charges
    input logic                          collector_ingress_lower,
    input tag_t                          collector_ingress_lower_tag,
    input logic                          release_ingress_settle_valid,
    input tag_t                          release_ingress_settle_tag,
    input logic [REPORT_CHARGE_BITS-1:0] release_ingress_settle_beats,

    output logic within_allowance
);

  localparam int DEBT_BITS = $clog2(MISS_ALLOWANCE + 2 * REPORT_BEATS_MAX + 1);
  localparam int CHARGE_BITS = REPORT_CHARGE_BITS;
  localparam int PENDING_BITS = CHARGE_BITS + 1;
  localparam int CHARGE_SLOTS_WANTED = 1 << $clog2(MISS_ALLOWANCE + REPORT_BEATS_MAX + 2);
  localparam int CHARGE_SLOTS = (CHARGE_SLOTS_WANTED < TAGS) ? CHARGE_SLOTS_WANTED : TAGS;
  localparam int CHARGE_SLOT_BITS = $clog2(CHARGE_SLOTS);
  localparam int COUNT_BITS = TAG_BITS + 1;

  typedef logic [DEBT_BITS-1:0] debt_t;
  typedef logic [CHARGE_BITS-1:0] charge_t;
  typedef logic [PENDING_BITS-1:0] pending_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  // Every unpaid charge holds at least the header beats, so the table must
  // hold every charge that the largest unpaid total can spread over
  if ((MISS_ALLOWANCE + REPORT_BEATS_MAX) / HEADER_BEATS >= CHARGE_SLOTS) begin : g_slots_check
    $error("the charge table is smaller than the unpaid charges it may hold");
  end

  localparam charge_t FULL_CHARGE = CHARGE_BITS'(REPORT_BEATS_MAX);
  localparam charge_t HEADER_CHARGE = CHARGE_BITS'(HEADER_BEATS);
  localparam debt_t ALLOWANCE = DEBT_BITS'(OUTPUT_ALLOWANCE);
  localparam debt_t ALLOWANCE_IN_MISS = DEBT_BITS'(MISS_ALLOWANCE);

  // A charge is kept per packet from its last beat at stage 3, in tag order,
  // while any of it is unpaid. Until stage 3 it is pending, because the tag
  // is assigned there. Given-up cycles repay the oldest charge first, so a
  // lowering or settlement gives back only what is still unpaid.
  debt_t                       debt_q;
  logic     [             1:0] pending_count_q;
  pending_t                    pending_paid_q;
  tag_t                        head_q;
  tag_t                        next_q;
  count_t                      record_count_q;
  charge_t                     head_paid_q;
  charge_t  [CHARGE_SLOTS-1:0] charge_q;

  logic                        repay;
  logic                        records_any;
  charge_t                     head_charge;
  charge_t                     head_charge_now;
  charge_t                     head_unpaid;
  charge_t                     head_unpaid_now;
  logic                        lower_hit;
  logic                        settle_hit;
  logic                        lower_at_head;
  logic                        settle_at_head;
  charge_t                     lower_refund;
  charge_t                     settle_refund;
  logic                        repay_head;
  logic                        repay_pending;
  logic                        head_done;
  pending_t                    pending_charged;
  pending_t                    pending_paid_now;
  charge_t                     transfer;
  logic                        create;
  logic                        create_full;
  logic                        divert;
  charge_t                     divert_refund;
  logic                        empty_after;
  logic     [   DEBT_BITS+1:0] debt_raised;
  logic     [   DEBT_BITS+1:0] debt_repaid;

  function automatic logic in_window(input tag_t tag, input tag_t head, input count_t count);
    tag_t distance;
    distance = tag - head;
    return (COUNT_BITS'(distance) < count);
  endfunction

  function automatic charge_t unpaid(input charge_t charge, input charge_t paid);
    return (charge > paid) ? charge - paid : '0;
  endfunction

  // A packet accepted while a record fill is in flight waits for that DRAM
  // read, which its latency figure allows for, so the charges may then run
  // further ahead
  assign within_allowance = (debt_q <= (cache_ingress_fill_pending ? ALLOWANCE_IN_MISS : ALLOWANCE));
  assign repay = !accept && (debt_q != '0);
  assign records_any = (record_count_q != '0);

  // Events on the charges in the window
  assign lower_hit = collector_ingress_lower && in_window(
      collector_ingress_lower_tag, head_q, record_count_q
  );
  assign settle_hit = release_ingress_settle_valid && in_window(
      release_ingress_settle_tag, head_q, record_count_q
  );
  assign lower_at_head = lower_hit && (collector_ingress_lower_tag == head_q);
  assign settle_at_head = settle_hit && (release_ingress_settle_tag == head_q);

  assign head_charge = charge_q[head_q[CHARGE_SLOT_BITS-1:0]];
  assign head_charge_now = lower_at_head ? HEADER_CHARGE
                         : settle_at_head ? release_ingress_settle_beats : head_charge;
  assign head_unpaid = records_any ? unpaid(head_charge, head_paid_q) : '0;
  assign head_unpaid_now = records_any ? unpaid(head_charge_now, head_paid_q) : '0;

  // Every charge in the window beyond the head is unpaid and still full
  assign lower_refund = !lower_hit ? '0
                      : lower_at_head ? head_unpaid - head_unpaid_now
                      : FULL_CHARGE - HEADER_CHARGE;
  assign settle_refund = !settle_hit ? '0
                       : settle_at_head ? head_unpaid - head_unpaid_now
                       : FULL_CHARGE - release_ingress_settle_beats;

  // Repayment, oldest first. A cycle that finds the head paid by an event
  // in the same cycle is not counted, which only errs towards withholding.
  assign pending_charged = PENDING_BITS'(pending_count_q) * PENDING_BITS'(FULL_CHARGE);
  assign repay_head = repay && records_any && (head_unpaid_now != '0);
  assign repay_pending = repay && !records_any && (pending_paid_q < pending_charged);
  assign head_done = records_any && (head_unpaid_now == CHARGE_BITS'(repay_head));

  // Stage 3 takes the oldest pending charge with what it has been repaid
  assign pending_paid_now = pending_paid_q + PENDING_BITS'(repay_pending);
  assign transfer = (pending_paid_now > PENDING_BITS'(FULL_CHARGE)) ? FULL_CHARGE
                  : CHARGE_BITS'(pending_paid_now);
  assign create = last_s3_valid && !last_s3_divert;
  assign create_full = create && (transfer == FULL_CHARGE);
  assign divert = last_s3_valid && last_s3_divert;
  assign divert_refund = divert ? FULL_CHARGE - transfer : '0;
  assign empty_after = (record_count_q == COUNT_BITS'(head_done));

  assign debt_raised = (DEBT_BITS + 2)'(debt_q)
                     + ((accept && accept_last) ? (DEBT_BITS + 2)'(FULL_CHARGE) : '0);
  assign debt_repaid = (DEBT_BITS + 2)'(repay_head || repay_pending)
                     + (DEBT_BITS + 2)'(lower_refund) + (DEBT_BITS + 2)'(settle_refund)
                     + (DEBT_BITS + 2)'(divert_refund);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_q          <= '0;
      pending_count_q <= '0;
      pending_paid_q  <= '0;
      head_q          <= '0;
      next_q          <= '0;
      record_count_q  <= '0;
      head_paid_q     <= '0;
      charge_q        <= '0;
    end else begin
      debt_q <= (debt_raised > debt_repaid) ? DEBT_BITS'(debt_raised - debt_repaid) : '0;

      // Pending charges between stage 0 and stage 3
      pending_count_q <= pending_count_q + 2'(accept && accept_last) - 2'(last_s3_valid);
      pending_paid_q  <= last_s3_valid ? pending_paid_now - PENDING_BITS'(transfer)
                                       : pending_paid_now;

      // Charges in tag order
      if (lower_hit) begin
        charge_q[collector_ingress_lower_tag[CHARGE_SLOT_BITS-1:0]] <= HEADER_CHARGE;
      end
      if (settle_hit) begin
        charge_q[release_ingress_settle_tag[CHARGE_SLOT_BITS-1:0]] <= release_ingress_settle_beats;
      end
      if (create && !create_full) begin
        charge_q[next_q[CHARGE_SLOT_BITS-1:0]] <= FULL_CHARGE;
      end
      if (create) begin
        next_q <= next_q + 1'b1;
      end
      record_count_q <= record_count_q - COUNT_BITS'(head_done)
                      + COUNT_BITS'(create && !create_full);

      if (empty_after && create) begin
        head_q      <= create_full ? next_q + 1'b1 : next_q;
        head_paid_q <= create_full ? '0 : transfer;
      end else if (head_done) begin
        head_q      <= head_q + 1'b1;
        head_paid_q <= '0;
      end else if (repay_head) begin
        head_paid_q <= head_paid_q + 1'b1;
      end
    end
  end

endmodule
