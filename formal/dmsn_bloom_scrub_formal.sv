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

    input logic                         scrub_active,
    input logic [WORD_ADDRESS_BITS-1:0] scrub_word,
    input logic                         copy_idle,
    input logic                         shadow_scrub_read,
    input logic                         copy_check_valid,
    input logic [FILTERS-1:0][HASHES-1:0] copy_check_fail,
    input logic                         shadow_check_valid,
    input logic [FILTERS-1:0][HASHES-1:0] shadow_check_fail,

    input logic                                                   op_valid_s1,
    input filter_t                                                filter_s1,
    input logic [HASHES-1:0][WORD_ADDRESS_BITS-1:0]               word_s1,
    input logic [HASHES-1:0]                                      written_next,
    input logic [HASHES-1:0][FILTER_WORD_BITS-1:0]                source,
    input logic [FILTERS-1:0][HASHES-1:0][FILTER_STORED_BITS-1:0] shadow_a_read_data,
    input logic [FILTERS-1:0][HASHES-1:0][FILTER_STORED_BITS-1:0] shadow_b_read_data,
    input logic [HASHES-1:0]                                      written_s2,
    input filter_t                                                filter_s2,
    input logic [HASHES-1:0][WORD_ADDRESS_BITS-1:0]               word_s2,
    input logic [HASHES-1:0][FILTER_STORED_BITS-1:0]              data_s2,
    input logic [HASHES-1:0]                                      written_s3,
    input filter_t                                                filter_s3,
    input logic [HASHES-1:0][WORD_ADDRESS_BITS-1:0]               word_s3,
    input logic [HASHES-1:0][FILTER_STORED_BITS-1:0]              data_s3,
    input logic                                                   op_valid_s2,
    input logic [FILTERS-1:0][HASHES-1:0]                         segment_write_enable,
    input logic [HASHES-1:0][FILTER_STORED_BITS-1:0]              segment_write_data,
    input logic                                                   sweep_write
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

  // Each word counts the idle read cycles (no beat at the read stage and a
  // shadow scrub read) since the pointer last left it. A failing check ends
  // the bound, because a repair waits for the write path.
  logic          idle;
  logic          failure_seen_q;
  word_address_t pointer_q;
  count_t        idle_count_q [WORDS];
  logic          visit_ok;

  assign idle = scrub_active && copy_idle && shadow_scrub_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failure_seen_q <= 1'b0;
      pointer_q      <= '0;
      for (int word = 0; word < WORDS; word++) begin
        idle_count_q[word] <= '0;
      end
    end else begin
      if ((copy_check_valid && copy_check_fail != '0)
          || (shadow_check_valid && shadow_check_fail != '0)) begin
        failure_seen_q <= 1'b1;
      end
      pointer_q <= scrub_word;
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
    visit_ok = visit_ok || failure_seen_q;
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
      bloom_write_source : assert (source_ok == '1);
      bloom_write_parity : assert (port_ok == '1);
      bloom_invariant_forward : assert (forward_ok);
    end
  end
`else
  bloom_scrub_visit :
  assert property (@(posedge clk) disable iff (!rst_n) visit_ok);
  bloom_write_source :
  assert property (@(posedge clk) disable iff (!rst_n) source_ok == '1);
  bloom_write_parity :
  assert property (@(posedge clk) disable iff (!rst_n) port_ok == '1);
  bloom_invariant_forward :
  assert property (@(posedge clk) disable iff (!rst_n) forward_ok);
`endif

endmodule
