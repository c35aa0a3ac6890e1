// ============================================================================
// dmsn_bloom_probe_checker.sv : Bloom probe, beat and failing word assertions
// ============================================================================

module dmsn_bloom_probe_checker
  import dmsn_pkg::*;
#(
    parameter int LATENCY = 4
) (
    input logic          clk,
    input logic          rst_n,
    input logic          bloom_init_done,
    input logic          hash_bloom_valid,
    input filter_map_t   hash_bloom_map,
    input probe_mask_t   hash_bloom_window_valid,
    input class_family_t hash_bloom_family,
    input filter_flags_t bloom_family,
    input filter_flags_t bloom_holds,
    input logic          bloom_collector_valid,
    input logic          bloom_collector_fail,
    input logic          scrub_s2,

    // Probe reads
    input logic [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0][FILTER_STORED_BITS-1:0] probe_data,
    input logic [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0][$clog2(
FILTER_WORD_BITS
)-1:0] probe_offset_s2,
    input logic [FILTERS-1:0][BEAT_BYTES-1:0] probe_enable_s2,
    input logic [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0] probe_bit,
    input logic valid_s2,
    input logic valid_s3,
    input logic [FILTERS-1:0][HASHES-1:0] segment_fail_s3,
    input logic [FILTERS-1:0][HASHES-1:0] written_s3
);

  typedef logic [FILTER_WORD_BITS-1:0] data_t;
  typedef logic [FILTER_STORED_BITS-1:0] word_t;

  // ==========================================================================
  // Initialization
  // ==========================================================================

  probe_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) hash_bloom_valid |-> bloom_init_done);

  // ==========================================================================
  // Probes
  // ==========================================================================

  logic map_legal;
  logic family_legal;
  logic family_b_probed;

  always_comb begin
    map_legal = 1'b1;
    for (int index = 0; index < CLASSES; index++) begin
      if (hash_bloom_map[index] >= filter_t'(FILTERS)) begin
        map_legal = 1'b0;
      end
      for (int other = 0; other < index; other++) begin
        if (hash_bloom_map[index] == hash_bloom_map[other]) begin
          map_legal = 1'b0;
        end
      end
    end
  end

  // A class with a valid window probes a filter that holds bits only with
  // the filter's own family
  always_comb begin
    family_legal = 1'b1;
    family_b_probed = 1'b0;
    for (int index = 0; index < CLASSES; index++) begin
      logic probed;
      probed = 1'b0;
      for (int position = 0; position < BEAT_BYTES; position++) begin
        probed |= hash_bloom_window_valid[position][index];
      end
      if (probed && bloom_holds[hash_bloom_map[index]]
          && hash_bloom_family[index] != bloom_family[hash_bloom_map[index]]) begin
        family_legal = 1'b0;
      end
      if (probed && bloom_family[hash_bloom_map[index]] == FAMILY_B) begin
        family_b_probed = 1'b1;
      end
    end
  end

  map_is_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) hash_bloom_valid |-> map_legal);

  probe_family_matches :
  assert property (@(posedge clk) disable iff (!rst_n) hash_bloom_valid |-> family_legal);

  beat_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
    hash_bloom_valid |-> ##LATENCY bloom_collector_valid);

  no_beat_made :
  assert property (@(posedge clk) disable iff (!rst_n)
    !hash_bloom_valid |-> ##LATENCY !bloom_collector_valid);

  // ==========================================================================
  // Failing words
  // ==========================================================================

  // A failing word turns a clear bit into a hit
  logic probe_forced;
  logic failing_read_clear;

  always_comb begin
    probe_forced       = 1'b0;
    failing_read_clear = 1'b0;
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int hash = 0; hash < HASHES; hash++) begin
        for (int position = 0; position < BEAT_BYTES; position++) begin
          word_t word;
          data_t data;
          word = probe_data[filter][hash][position];
          data = word[FILTER_WORD_BITS-1:0];
          if (probe_enable_s2[filter][position] && ^word) begin
            probe_forced |= !data[probe_offset_s2[filter][hash][position]];
            failing_read_clear |= !probe_bit[filter][hash][position];
          end
        end
      end
    end
  end

  failing_word_reads_set :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 |-> !failing_read_clear);

  // Beat fail flag for policing, two stages after the read
  logic beat_failing;
  logic beat_failing_s3_q;
  logic beat_failing_out_q;

  always_comb begin
    beat_failing = 1'b0;
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int hash = 0; hash < HASHES; hash++) begin
        for (int position = 0; position < BEAT_BYTES; position++) begin
          beat_failing |= probe_enable_s2[filter][position] && (^probe_data[filter][hash][position]);
        end
      end
    end
    beat_failing = beat_failing && valid_s2 && !scrub_s2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_failing_s3_q  <= 1'b0;
      beat_failing_out_q <= 1'b0;
    end else begin
      beat_failing_s3_q  <= beat_failing;
      beat_failing_out_q <= beat_failing_s3_q;
    end
  end

  beat_fail_matches_probes :
  assert property (@(posedge clk) disable iff (!rst_n) bloom_collector_fail == beat_failing_out_q);

  beat_fail_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bloom_collector_fail |-> bloom_collector_valid);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  family_b_probe :
  cover property (@(posedge clk) disable iff (!rst_n) hash_bloom_valid && family_b_probed);

  beat_failing_to_collector :
  cover property (@(posedge clk) disable iff (!rst_n) bloom_collector_valid && bloom_collector_fail);

  probe_forced_hit :
  cover property (@(posedge clk) disable iff (!rst_n) valid_s2 && probe_forced);

  probe_failed_while_written :
  cover property (@(posedge clk) disable iff (!rst_n)
    valid_s3 && (segment_fail_s3 & written_s3) != '0);

endmodule

bind dmsn_bloom dmsn_bloom_probe_checker u_bloom_probe_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .bloom_init_done        (bloom_init_done),
    .hash_bloom_valid       (hash_bloom_valid),
    .hash_bloom_map         (hash_bloom_beat.meta.map),
    .hash_bloom_window_valid(hash_bloom_window_valid),
    .hash_bloom_family      (hash_bloom_family),
    .bloom_family           (bloom_family),
    .bloom_holds            (bloom_holds),
    .bloom_collector_valid  (bloom_collector_valid),
    .bloom_collector_fail   (bloom_collector_fail),
    .scrub_s2               (scrub_s2),
    .probe_data             (probe_data),
    .probe_offset_s2        (probe_offset_s2),
    .probe_enable_s2        (probe_enable_s2),
    .probe_bit              (probe_bit),
    .valid_s2               (valid_s2),
    .valid_s3               (valid_s3),
    .segment_fail_s3        (segment_fail_s3),
    .written_s3             (written_s3)
);
