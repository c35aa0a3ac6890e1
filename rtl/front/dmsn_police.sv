// ============================================================================
// dmsn_police.sv : candidate policing levels of the hit FIFO
// ============================================================================

module dmsn_police
  import dmsn_pkg::*;
#(
    parameter int DEPTH        = COLLECTOR_DEPTH,
    parameter int POINTER_BITS = $clog2(DEPTH),
    parameter int HIT_BITS     = BEAT_BYTES * CLASSES,
    parameter int COUNT_BITS   = $clog2(HIT_BITS + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            beat_valid,
    input  logic                            beat_keep,
    input  logic                            beat_last,
    input  logic                            beat_fail,
    input  logic         [    HIT_BITS-1:0] beat_hit,
    input  beat_police_t                    beat_police,
    input  logic         [POINTER_BITS-1:0] write_pointer,
    input  logic                            head_load,
    input  logic         [POINTER_BITS-1:0] read_pointer,
    input  logic                            second_present,
    input  logic                            head_dropping,
    input  logic                            head_valid,
    input  logic                            head_last,
    input  logic                            emit_candidate,
    input  logic                            beat_done,
    output logic                            head_spend,
    output group_t                          head_group,
    output logic                            blocked,
    output logic                            final_take,
    output logic                            skip,
    output logic                            skip_charged,
    output group_t                          skip_group,
    output logic         [  COUNT_BITS-1:0] skip_count
);

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================

  localparam int LEVEL_BITS = POLICE_LEVEL_BITS;
  localparam int FRACTION_BITS = POLICE_FRACTION_BITS;
  localparam int DIFFERENCE_BITS = LEVEL_BITS + 3;
  localparam police_level_t ONE = police_level_t'(1) << FRACTION_BITS;

  typedef logic [DIFFERENCE_BITS-1:0] difference_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  // Police fields of one queued beat. The limit is the cap less the carried
  // refill, and 0 when the refill alone reaches the cap, so the refilled
  // level saturates whenever the level before the refill is at least the
  // limit. The pair fields add the refill of the queued beat before, of the
  // same packet, for a load that skips that beat.
  typedef struct packed {
    police_mode_e  mode;
    group_t        group;
    logic          start;
    logic          fresh;
    logic          fail;
    logic          last;
    count_t        hits;
    police_burst_t burst;
    police_level_t carried;
    police_level_t limit;
  } police_entry_t;

  typedef struct packed {
    police_level_t carried;
    police_level_t limit;
  } police_pair_t;

  function automatic police_level_t cap_of(input police_burst_t burst);
    return {burst, FRACTION_BITS'(0)};
  endfunction

  // ==========================================================================
  // Refills of beats left out of the FIFO
  // ==========================================================================

  logic          [  LEVEL_BITS:0] refill_sum;
  logic          [LEVEL_BITS+1:0] pair_sum;
  police_level_t                  carried;
  police_level_t                  pair_carried;
  police_level_t                  write_cap;
  difference_t                    difference;
  difference_t                    pair_difference;
  police_level_t                  limit;
  police_level_t                  pair_limit;
  count_t                         hits;
  police_level_t                  pending_q;
  police_level_t                  previous_q;
  logic                           packet_open_q;
  police_entry_t                  write_entry;
  police_pair_t                   write_pair;

  assign refill_sum = {1'b0, pending_q} + {1'b0, beat_police.refill};
  assign carried = refill_sum[LEVEL_BITS] ? '1 : refill_sum[LEVEL_BITS-1:0];

  // The limits and the pair sum take their operands in carry-save adds
  // beside the carried sum, so none waits on another add. A difference is
  // negative when its top bit is set.
  assign write_cap = cap_of(beat_police.burst);
  assign difference = difference_t'({3'b000, write_cap}) - difference_t'({3'b000, pending_q})
                    - difference_t'({3'b000, beat_police.refill});
  assign limit = difference[DIFFERENCE_BITS-1] ? '0 : difference[LEVEL_BITS-1:0];
  assign pair_sum = {2'b00, previous_q} + {2'b00, pending_q} + {2'b00, beat_police.refill};
  assign pair_carried = (pair_sum[LEVEL_BITS+1:LEVEL_BITS] != '0) ? '1 : pair_sum[LEVEL_BITS-1:0];
  assign pair_difference = difference_t'({3'b000, write_cap})
                         - difference_t'({3'b000, previous_q})
                         - difference_t'({3'b000, pending_q})
                         - difference_t'({3'b000, beat_police.refill});
  assign pair_limit = pair_difference[DIFFERENCE_BITS-1] ? '0 : pair_difference[LEVEL_BITS-1:0];

  always_comb begin
    hits = '0;
    for (int index = 0; index < HIT_BITS; index++) begin
      hits += count_t'(beat_hit[index]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q     <= '0;
      previous_q    <= '0;
      packet_open_q <= 1'b0;
    end else if (beat_valid) begin
      pending_q <= beat_keep ? '0 : carried;
      if (beat_keep) begin
        previous_q    <= carried;
        packet_open_q <= !beat_last;
      end
    end
  end

  assign write_entry.mode    = beat_police.mode;
  assign write_entry.group   = beat_police.group;
  assign write_entry.start   = !packet_open_q;
  assign write_entry.fresh   = beat_police.fresh && !packet_open_q;
  assign write_entry.fail    = beat_fail;
  assign write_entry.last    = beat_last;
  assign write_entry.hits    = hits;
  assign write_entry.burst   = beat_police.burst;
  assign write_entry.carried = carried;
  assign write_entry.limit   = limit;
  assign write_pair.carried  = pair_carried;
  assign write_pair.limit    = pair_limit;

  // ==========================================================================
  // Entry copy in flops
  // ==========================================================================

  // The hit RAM answers a cycle after the read, too late for the refill, so
  // the police fields are kept in flops and read by the read pointer.
  police_entry_t                    entries_q      [DEPTH];
  police_pair_t                     pairs_q        [DEPTH];
  police_entry_t                    next_entry;
  police_pair_t                     second_pair;
  logic                             second_fail;
  logic          [POINTER_BITS-1:0] second_pointer;

  always_ff @(posedge clk) begin
    if (beat_keep) begin
      entries_q[write_pointer] <= write_entry;
      pairs_q[write_pointer]   <= write_pair;
    end
  end

  assign second_pointer = read_pointer + 1'b1;
  assign next_entry     = entries_q[read_pointer];
  assign second_pair    = pairs_q[second_pointer];
  assign second_fail    = entries_q[second_pointer].fail;

  // ==========================================================================
  // Refill at the head load
  // ==========================================================================

  // The level of the packet in flight is the source mid-packet, and also for
  // a packet of the same group that follows it directly, whose stored level
  // is not written yet. The adds for the cases with and without an emission
  // in this cycle run beside the add on the stored level, and the emission
  // selects late. A second set of adds gives the level of the beat after
  // the next, with both refills, for a load that skips the next beat.
  police_level_t levels_q          [GROUPS];
  police_level_t level_q;
  police_level_t level_spent;
  police_level_t stored;
  police_level_t cap;
  police_level_t sum_hold;
  police_level_t sum_spent;
  police_level_t sum_stored;
  logic          over_hold;
  logic          over_spent;
  logic          over_stored;
  logic          spend_now;
  logic          follow;
  police_level_t level_hold_next;
  police_level_t level_spent_next;
  police_level_t level_stored_next;
  police_level_t level_next;
  police_level_t pair_hold;
  police_level_t pair_spent;
  police_level_t pair_stored;
  police_level_t level_pair_next;
  logic          skippable;
  logic          head_drop_q;
  logic          head_charged_q;
  logic          head_spend_q;
  group_t        head_group_q;

  assign spend_now = emit_candidate && head_spend_q;
  assign level_spent = level_q - ONE;
  assign stored = levels_q[next_entry.group];
  assign cap = cap_of(next_entry.burst);

  assign sum_hold = level_q + next_entry.carried;
  assign sum_spent = level_spent + next_entry.carried;
  assign sum_stored = stored + next_entry.carried;
  assign over_hold = level_q >= next_entry.limit;
  assign over_spent = level_spent >= next_entry.limit;
  assign over_stored = stored >= next_entry.limit;

  assign level_hold_next = over_hold ? cap : sum_hold;
  assign level_spent_next = over_spent ? cap : sum_spent;
  assign level_stored_next = over_stored ? cap : sum_stored;

  assign pair_hold = (level_q >= second_pair.limit) ? cap : level_q + second_pair.carried;
  assign pair_spent = (level_spent >= second_pair.limit) ? cap : level_spent + second_pair.carried;
  assign pair_stored = (stored >= second_pair.limit) ? cap : stored + second_pair.carried;

  // A head beat is never held while the next is loaded, so a valid head
  // finishes in this cycle
  assign follow = !next_entry.start
               || (head_valid && head_last && head_charged_q && head_group_q == next_entry.group);

  always_comb begin
    if (next_entry.fresh) begin
      level_next      = cap;
      level_pair_next = cap;
    end else if (!follow) begin
      level_next      = level_stored_next;
      level_pair_next = pair_stored;
    end else if (spend_now) begin
      level_next      = level_spent_next;
      level_pair_next = pair_spent;
    end else begin
      level_next      = level_hold_next;
      level_pair_next = pair_hold;
    end
  end

  // A load skips a non-last beat that would drop every hit or that belongs
  // to a dropped packet, and reads the beat after it in its place, so the
  // skipped beat costs no cycle. The beat after it is of the same packet.
  // The skip waits while the finishing head beat drops hits, which keeps
  // the dropped counts one beat a cycle. The decision drives the hit RAM read
  // address, one add and a zero test behind the flop copy, in parallel with
  // the emit path that decides the load.
  assign skippable = !next_entry.last
      && (next_entry.mode == POLICE_DROPPED
          || (next_entry.mode == POLICE_CHARGED && !next_entry.fail
              && level_next[LEVEL_BITS-1:FRACTION_BITS] == '0));
  assign skip = head_load && second_present && !head_dropping && skippable;
  assign skip_charged = next_entry.mode == POLICE_CHARGED;
  assign skip_group = next_entry.group;
  assign skip_count = next_entry.hits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (head_load && next_entry.mode == POLICE_CHARGED) begin
      level_q <= skip ? level_pair_next : level_next;
    end else if (spend_now) begin
      level_q <= level_spent;
    end
  end

  // Stored levels, written when a charged packet finishes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int group = 0; group < GROUPS; group++) begin
        levels_q[group] <= '0;
      end
    end else if (beat_done && head_last && head_charged_q) begin
      levels_q[head_group_q] <= spend_now ? level_spent : level_q;
    end
  end

  // ==========================================================================
  // Head beat policing
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_drop_q    <= 1'b0;
      head_charged_q <= 1'b0;
      head_spend_q   <= 1'b0;
      head_group_q   <= '0;
    end else if (head_load) begin
      head_drop_q <= next_entry.mode == POLICE_DROPPED;
      head_charged_q <= next_entry.mode == POLICE_CHARGED;
      head_spend_q <= next_entry.mode == POLICE_CHARGED && !(skip ? second_fail : next_entry.fail);
      head_group_q <= next_entry.group;
    end
  end

  // Short compares on the registered level, the only policing on the emit
  // path
  assign blocked    = head_drop_q || (head_spend_q && level_q[LEVEL_BITS-1:FRACTION_BITS] == '0);
  assign final_take = head_spend_q && level_q[LEVEL_BITS-1:FRACTION_BITS] == police_burst_t'(1);
  assign head_spend = head_spend_q;
  assign head_group = head_group_q;

endmodule
