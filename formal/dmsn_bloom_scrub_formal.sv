// ============================================================================
// dmsn_bloom_scrub_formal.sv : filter scrub visit bound and repair sources
// ============================================================================

module dmsn_bloom_scrub_formal
  import dmsn_pkg::*;
#(
    parameter int WORD_ADDRESS_BITS = HASH_BITS - $clog2(FILTER_WORD_BITS),
    parameter int VISIT_CYCLES      = 5
) (
    input logic clk,
    input logic rst_n,

    input logic                                     scrub_active,
    input logic [WORD_ADDRESS_BITS-1:0]             scrub_word,
    input logic                                     copy_idle,
    input logic                                     shadow_scrub_read,
    input logic                                     copy_check_valid,
    input logic [          FILTERS-1:0][HASHES-1:0] copy_check_fail,
    input logic                                     shadow_check_valid,
    input logic [          FILTERS-1:0][HASHES-1:0] shadow_check_fail,

    // Visit reads in flight and the scrub's visit state
    input logic [2:0]                        copy_read_valid,
    input logic [2:0][WORD_ADDRESS_BITS-1:0] copy_read_word,
    input logic [1:0]                        shadow_read_valid,
    input logic [1:0][WORD_ADDRESS_BITS-1:0] shadow_read_word,
    input logic                              scrub_visiting,
    input logic                              scrub_failing,
    input logic                              scrub_copy_seen,
    input logic                              scrub_shadow_seen,

    input logic op_valid_s1,
    input filter_t filter_s1,
    input logic [HASHES-1:0][WORD_ADDRESS_BITS-1:0] word_s1,
    input logic [HASHES-1:0] written_next,
    input logic [HASHES-1:0][FILTER_WORD_BITS-1:0] source,
    input logic [FILTERS-1:0][HASHES-1:0][FILTER_STORED_BITS-1:0] shadow_a_read_data,
    input logic [FILTERS-1:0][HASHES-1:0][FILTER_STORED_BITS-1:0] shadow_b_read_data,
    input logic [HASHES-1:0] written_s2,
    input filter_t filter_s2,
    input logic [HASHES-1:0][WORD_ADDRESS_BITS-1:0] word_s2,
    input logic [HASHES-1:0][FILTER_STORED_BITS-1:0] data_s2,
    input logic [HASHES-1:0] written_s3,
    input filter_t filter_s3,
    input logic [HASHES-1:0][WORD_ADDRESS_BITS-1:0] word_s3,
    input logic [HASHES-1:0][FILTER_STORED_BITS-1:0] data_s3,
    input logic op_valid_s2,
    input logic [FILTERS-1:0][HASHES-1:0] segment_write_enable,
    input logic [HASHES-1:0][FILTER_STORED_BITS-1:0] segment_write_data,
    input logic sweep_write
);

  localparam int WORDS = 1 << WORD_ADDRESS_BITS;
  localparam int VISIT_BOUND = WORDS * VISIT_CYCLES;
  localparam int COUNT_BITS = $clog2(VISIT_BOUND + 2);

  typedef logic [WORD_ADDRESS_BITS-1:0] word_address_t;
  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [FILTER_STORED_BITS-1:0] stored_t;

  // ==========================================================================
  // Visit bound
  // ==========================================================================

  // Each word counts the idle read cycles (no probe read at the read stage
  // and a shadow scrub read) since the pointer last left it. The bound ends
  // at the first failing check, because a repair waits for the write path,
  // and at the first pause of the scrub, because a paused scrub drops its
  // visit.
  logic          idle;
  logic          failure_seen_q;
  logic          started_q;
  logic          paused_q;
  logic          visit_scope;
  word_address_t pointer_q;
  count_t        idle_count_q   [WORDS];
  count_t        visit_cost_q;
  logic          visit_ok;

  assign idle = scrub_active && copy_idle && shadow_scrub_read;
  assign visit_scope = !failure_seen_q && !paused_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failure_seen_q <= 1'b0;
      started_q      <= 1'b0;
      paused_q       <= 1'b0;
      pointer_q      <= '0;
      visit_cost_q   <= '0;
      for (int word = 0; word < WORDS; word++) begin
        idle_count_q[word] <= '0;
      end
    end else begin
      if ((copy_check_valid && copy_check_fail != '0)
          || (shadow_check_valid && shadow_check_fail != '0)) begin
        failure_seen_q <= 1'b1;
      end
      if (scrub_active) begin
        started_q <= 1'b1;
      end else if (started_q) begin
        paused_q <= 1'b1;
      end
      pointer_q <= scrub_word;
      if (scrub_word != pointer_q) begin
        visit_cost_q <= count_t'(idle);
      end else if (idle && visit_cost_q != '1) begin
        visit_cost_q <= visit_cost_q + 1'b1;
      end
      for (int word = 0; word < WORDS; word++) begin
        if (pointer_q == word_address_t'(word) && scrub_word != word_address_t'(word)) begin
          idle_count_q[word] <= count_t'(idle);
        end else if (idle && idle_count_q[word] != '1) begin
          idle_count_q[word] <= idle_count_q[word] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    visit_ok = 1'b1;
    for (int word = 0; word < WORDS; word++) begin
      if (idle_count_q[word] > count_t'(VISIT_BOUND)) begin
        visit_ok = 1'b0;
      end
    end
    visit_ok = visit_ok || !visit_scope;
  end

  // ==========================================================================
  // Visit invariants
  // ==========================================================================

  // The cost of a word is the idle cycles spent at it, at most VISIT_CYCLES.
  // A word d words behind the pointer has counted at most d full costs and
  // the cost of the pointer word so far. With the read invariant below this
  // closes the induction that the visit bound alone does not.
  logic count_ok;

  always_comb begin
    word_address_t behind;
    count_ok = (visit_cost_q <= count_t'(VISIT_CYCLES));
    for (int word = 0; word < WORDS; word++) begin
      behind = pointer_q - word_address_t'(word) - word_address_t'(1);
      if ({1'b0, idle_count_q[word]}
          > (COUNT_BITS + 1)'(VISIT_CYCLES * behind) + {1'b0, visit_cost_q}) begin
        count_ok = 1'b0;
      end
    end
    count_ok = count_ok || !visit_scope;
  end

  // Each idle cycle at the pointer word puts one copy read and one shadow
  // read of it into the pipelines, so the cost so far bounds how far its
  // oldest reads have gone, and a cost of four means the word is visited.
  // In the cycle after the pointer moves no visit has begun.
  logic [2:0] copy_at;
  logic [1:0] shadow_at;
  logic       steady;
  logic       reads_ok;

  always_comb begin
    for (int stage = 0; stage < 3; stage++) begin
      copy_at[stage] = copy_read_valid[stage] && copy_read_word[stage] == scrub_word;
    end
    for (int stage = 0; stage < 2; stage++) begin
      shadow_at[stage] = shadow_read_valid[stage] && shadow_read_word[stage] == scrub_word;
    end
    steady   = (scrub_word == pointer_q);

    reads_ok = scrub_visiting && !scrub_failing;
    if (steady) begin
      if (visit_cost_q >= 1) begin
        reads_ok &= started_q;
        reads_ok &= copy_at != '0 || scrub_copy_seen;
        reads_ok &= shadow_at != '0 || scrub_shadow_seen;
      end
      if (visit_cost_q >= 2) begin
        reads_ok &= copy_at[2:1] != '0 || scrub_copy_seen;
        reads_ok &= shadow_at[1] || scrub_shadow_seen;
      end
      if (visit_cost_q >= 3) begin
        reads_ok &= copy_at[2] || scrub_copy_seen;
        reads_ok &= scrub_shadow_seen;
      end
      reads_ok &= (visit_cost_q < 4) || scrub_copy_seen;
      reads_ok &= (visit_cost_q <= 4);
    end else begin
      reads_ok &= scrub_word == pointer_q + 1'b1;
      reads_ok &= !scrub_copy_seen && !scrub_shadow_seen;
    end
    reads_ok = reads_ok || !visit_scope;
  end

  // ==========================================================================
  // Write sources
  // ==========================================================================

  // The word taken for each written segment is the newest forwarded write,
  // else shadow A when its parity passes, else shadow B. The taken word must
  // pass, and its data bits must be the source of the merge.
  stored_t [HASHES-1:0] shadow_a;
  stored_t [HASHES-1:0] shadow_b;
  stored_t [HASHES-1:0] taken;
  logic    [HASHES-1:0] source_ok;
  logic    [HASHES-1:0] port_ok;

  always_comb begin
    for (int segment = 0; segment < HASHES; segment++) begin
      shadow_a[segment] = '0;
      shadow_b[segment] = '0;
      for (int filter = 0; filter < FILTERS; filter++) begin
        if (filter_s1 == filter_t'(filter)) begin
          shadow_a[segment] = shadow_a_read_data[filter][segment];
          shadow_b[segment] = shadow_b_read_data[filter][segment];
        end
      end

      if (written_s2[segment] && filter_s2 == filter_s1 && word_s2[segment] == word_s1[segment]) begin
        taken[segment] = data_s2[segment];
      end else if (written_s3[segment] && filter_s3 == filter_s1
                   && word_s3[segment] == word_s1[segment]) begin
        taken[segment] = data_s3[segment];
      end else if (!(^shadow_a[segment])) begin
        taken[segment] = shadow_a[segment];
      end else begin
        taken[segment] = shadow_b[segment];
      end

      source_ok[segment] = !(op_valid_s1 && written_next[segment])
                        || (!(^taken[segment])
                            && source[segment] == taken[segment][FILTER_WORD_BITS-1:0]);

      port_ok[segment] = 1'b1;
      for (int filter = 0; filter < FILTERS; filter++) begin
        if (segment_write_enable[filter][segment] && ^segment_write_data[segment]) begin
          port_ok[segment] = 1'b0;
        end
      end
    end
  end

  // Words in flight carry fresh parity
  logic forward_ok;

  always_comb begin
    forward_ok = (written_s2 == '0) || op_valid_s2;
    for (int segment = 0; segment < HASHES; segment++) begin
      if ((written_s2[segment] && ^data_s2[segment]) || (written_s3[segment] && ^data_s3[segment])) begin
        forward_ok = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      bloom_scrub_visit : assert (visit_ok);
      bloom_invariant_visit_count : assert (count_ok);
      bloom_invariant_visit_reads : assert (reads_ok);
      bloom_write_source : assert (source_ok == '1);
      bloom_write_parity : assert (port_ok == '1);
      bloom_invariant_forward : assert (forward_ok);
    end
  end
`else
  bloom_scrub_visit :
  assert property (@(posedge clk) disable iff (!rst_n) visit_ok);
  bloom_invariant_visit_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_ok);
  bloom_invariant_visit_reads :
  assert property (@(posedge clk) disable iff (!rst_n) reads_ok);
  bloom_write_source :
  assert property (@(posedge clk) disable iff (!rst_n) source_ok == '1);
  bloom_write_parity :
  assert property (@(posedge clk) disable iff (!rst_n) port_ok == '1);
  bloom_invariant_forward :
  assert property (@(posedge clk) disable iff (!rst_n) forward_ok);
`endif

endmodule
