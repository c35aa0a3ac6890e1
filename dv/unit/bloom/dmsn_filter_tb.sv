// ============================================================================
// dmsn_filter_tb.sv : hash unit chained into the Bloom array
// ============================================================================

module dmsn_filter_tb
  import dmsn_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic bloom_init_done,

    input logic        window_hash_valid,
    input scan_beat_t  window_hash_beat,
    input probe_mask_t window_hash_window_valid,

    input key_banks_t regs_hash_key,

    input  logic          command_bloom_write_valid,
    input  filter_write_t command_bloom_write,
    output logic          bloom_command_write_ready,
    output logic          bloom_command_set_done,
    output logic          bloom_command_set_failed,

    output filter_flags_t bloom_family,
    output filter_flags_t bloom_holds,

    output logic        bloom_collector_valid,
    output scan_beat_t  bloom_collector_beat,
    output probe_mask_t bloom_collector_hit,

    input  logic           regs_bloom_scrub_enable,
    output counter_steps_t bloom_counts,
    output causes_t        bloom_causes,
    output parity_event_t  bloom_regs_parity_event
);

  logic          hash_bloom_valid;
  scan_beat_t    hash_bloom_beat;
  probe_mask_t   hash_bloom_window_valid;
  probe_hash_t   hash_bloom_hash;
  class_family_t hash_bloom_family;

  dmsn_hash u_hash (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .window_hash_valid       (window_hash_valid),
      .window_hash_beat        (window_hash_beat),
      .window_hash_window_valid(window_hash_window_valid),
      .regs_hash_key           (regs_hash_key),
      .bloom_hash_family       (bloom_family),
      .hash_bloom_valid        (hash_bloom_valid),
      .hash_bloom_beat         (hash_bloom_beat),
      .hash_bloom_window_valid (hash_bloom_window_valid),
      .hash_bloom_hash         (hash_bloom_hash),
      .hash_bloom_family       (hash_bloom_family)
  );

  dmsn_bloom u_bloom (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .bloom_init_done          (bloom_init_done),
      .hash_bloom_valid         (hash_bloom_valid),
      .hash_bloom_beat          (hash_bloom_beat),
      .hash_bloom_window_valid  (hash_bloom_window_valid),
      .hash_bloom_hash          (hash_bloom_hash),
      .hash_bloom_family        (hash_bloom_family),
      .command_bloom_write_valid(command_bloom_write_valid),
      .command_bloom_write      (command_bloom_write),
      .bloom_command_write_ready(bloom_command_write_ready),
      .bloom_family             (bloom_family),
      .bloom_holds              (bloom_holds),
      .bloom_command_set_done   (bloom_command_set_done),
      .bloom_command_set_failed (bloom_command_set_failed),
      .bloom_collector_valid    (bloom_collector_valid),
      .bloom_collector_beat     (bloom_collector_beat),
      .bloom_collector_hit      (bloom_collector_hit),
      .regs_bloom_scrub_enable  (regs_bloom_scrub_enable),
      .bloom_counts             (bloom_counts),
      .bloom_causes             (bloom_causes),
      .bloom_regs_parity_event  (bloom_regs_parity_event)
  );

endmodule
