// ============================================================================
// dmsn_bloom_array_harness.sv : filter scrub inside the Bloom array
// ============================================================================

module dmsn_bloom_array_harness
  import dmsn_pkg::*;
(
    input logic          clk,
    input logic          hash_bloom_valid,
    input scan_beat_t    hash_bloom_beat,
    input probe_mask_t   hash_bloom_window_valid,
    input probe_hash_t   hash_bloom_hash,
    input class_family_t hash_bloom_family,
    input logic          command_valid,
    input filter_write_t command,
    input logic          scrub_enable
);

  localparam int WORD_ADDRESS_BITS = HASH_BITS - $clog2(FILTER_WORD_BITS);

  // Idle read cycles as the interface specification defines them. They are
  // taken from the probe inputs and not from the array, so that an array
  // that withholds the read ports in such a cycle fails the bound.
  logic probe_read;

  assign probe_read = hash_bloom_valid && (hash_bloom_window_valid != '0);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // ==========================================================================
  // Array
  // ==========================================================================

  // The RAM wrappers are cut by the run script, so every read returns free
  // data and any word may fail its parity
  logic           bloom_init_done;
  logic           bloom_command_write_ready;
  filter_flags_t  bloom_family;
  filter_flags_t  bloom_holds;
  logic           bloom_command_set_done;
  logic           bloom_command_set_failed;
  logic           bloom_collector_valid;
  scan_beat_t     bloom_collector_beat;
  probe_mask_t    bloom_collector_hit;
  counter_steps_t bloom_counts;
  causes_t        bloom_causes;
  parity_event_t  bloom_regs_parity_event;

  dmsn_bloom u_bloom (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .bloom_init_done          (bloom_init_done),
      .hash_bloom_valid         (hash_bloom_valid),
      .hash_bloom_beat          (hash_bloom_beat),
      .hash_bloom_window_valid  (hash_bloom_window_valid),
      .hash_bloom_hash          (hash_bloom_hash),
      .hash_bloom_family        (hash_bloom_family),
      .command_bloom_write_valid(command_valid),
      .command_bloom_write      (command),
      .bloom_command_write_ready(bloom_command_write_ready),
      .bloom_family             (bloom_family),
      .bloom_holds              (bloom_holds),
      .bloom_command_set_done   (bloom_command_set_done),
      .bloom_command_set_failed (bloom_command_set_failed),
      .bloom_collector_valid    (bloom_collector_valid),
      .bloom_collector_beat     (bloom_collector_beat),
      .bloom_collector_hit      (bloom_collector_hit),
      .regs_bloom_scrub_enable  (scrub_enable),
      .bloom_counts             (bloom_counts),
      .bloom_causes             (bloom_causes),
      .bloom_regs_parity_event  (bloom_regs_parity_event)
  );

  // ==========================================================================
  // Checker
  // ==========================================================================

  // Both read pipelines are the array's own. State 0 is SCRUB_VISIT, and
  // the proof frontend does not resolve the label through the hierarchy.
  dmsn_bloom_scrub_formal #(
      .WORD_ADDRESS_BITS(WORD_ADDRESS_BITS)
  ) u_formal (
      .clk                 (clk),
      .rst_n               (rst_n),
      .scrub_active        (u_bloom.scrub_active),
      .scrub_word          (u_bloom.scrub_word),
      .copy_idle           (!probe_read),
      .shadow_scrub_read   (u_bloom.shadow_scrub_read),
      .copy_check_valid    (u_bloom.scrub_s3),
      .copy_check_fail     (u_bloom.segment_fail_s3),
      .shadow_check_valid  (u_bloom.shadow_check_valid),
      .shadow_check_fail   (u_bloom.shadow_check_fail),
      .copy_read_valid     ({u_bloom.scrub_s3, u_bloom.scrub_s2, u_bloom.scrub_s1}),
      .copy_read_word      ({u_bloom.scrub_word_s3, u_bloom.scrub_word_s2, u_bloom.scrub_word_s1}),
      .shadow_read_valid   ({u_bloom.shadow_check_valid, u_bloom.shadow_scrub_s1}),
      .shadow_read_word    ({u_bloom.shadow_check_word, u_bloom.shadow_word_s1}),
      .scrub_visiting      (u_bloom.u_scrub.state == 2'd0),
      .scrub_failing       ((u_bloom.u_scrub.copy_failed | u_bloom.u_scrub.shadow_failed) != '0),
      .scrub_copy_seen     (u_bloom.u_scrub.copy_seen),
      .scrub_shadow_seen   (u_bloom.u_scrub.shadow_seen),
      .op_valid_s1         (u_bloom.u_write.op_valid_s1),
      .filter_s1           (u_bloom.u_write.filter_s1),
      .word_s1             (u_bloom.u_write.word_s1),
      .written_next        (u_bloom.u_write.written_next),
      .source              (u_bloom.u_write.source),
      .shadow_a_read_data  (u_bloom.shadow_a_read_data),
      .shadow_b_read_data  (u_bloom.shadow_b_read_data),
      .written_s2          (u_bloom.u_write.written_s2),
      .filter_s2           (u_bloom.u_write.filter_s2),
      .word_s2             (u_bloom.u_write.word_s2),
      .data_s2             (u_bloom.u_write.data_s2),
      .written_s3          (u_bloom.u_write.written_s3),
      .filter_s3           (u_bloom.u_write.filter_s3),
      .word_s3             (u_bloom.u_write.word_s3),
      .data_s3             (u_bloom.u_write.data_s3),
      .op_valid_s2         (u_bloom.u_write.op_valid_s2),
      .segment_write_enable(u_bloom.segment_write_enable),
      .segment_write_data  (u_bloom.segment_write_data),
      .sweep_write         (u_bloom.u_write.sweep_write)
  );

  // ==========================================================================
  // Contracts
  // ==========================================================================

  // The command engine names only physical filters. The visit bound is
  // claimed for passes without a failing check. Probes, commands and the
  // scrub enable are otherwise free in every cycle.
  always_comb begin
    if (rst_n) begin
      bloom_command_filter : assume (!command_valid || command.filter < filter_t'(FILTERS));
      bloom_no_failure :
      assume ((!u_bloom.scrub_s3 || u_bloom.segment_fail_s3 == '0)
              && (!u_bloom.shadow_check_valid || u_bloom.shadow_check_fail == '0));
    end
  end

  // ==========================================================================
  // Covers
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      cover_idle_empty_beat : cover (u_formal.idle && hash_bloom_valid);
      cover_pointer_move : cover (u_bloom.scrub_word != u_formal.pointer_q);
    end
  end

endmodule
