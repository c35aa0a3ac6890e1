// ============================================================================
// dmsn_bloom_scrub_harness.sv : filter scrub and write path under free traffic
// ============================================================================

module dmsn_bloom_scrub_harness
  import dmsn_pkg::*;
#(
    parameter int WORD_ADDRESS_BITS = HASH_BITS - $clog2(FILTER_WORD_BITS),
    parameter int SETTLE_CYCLES     = 4
) (
    input logic                                                            clk,
    input logic                                                            hash_bloom_valid,
    input probe_mask_t                                                     hash_bloom_window_valid,
    input logic                                                            scrub_enable,
    input logic                                                            command_valid,
    input filter_write_t                                                   command,
    input logic          [FILTERS-1:0][HASHES-1:0][FILTER_STORED_BITS-1:0] shadow_a_read_data,
    input logic          [FILTERS-1:0][HASHES-1:0][FILTER_STORED_BITS-1:0] shadow_b_read_data,
    input logic          [FILTERS-1:0][HASHES-1:0]                         copy_fail,
    input logic          [FILTERS-1:0][HASHES-1:0]                         shadow_fail
);

  localparam int WORDS = 1 << WORD_ADDRESS_BITS;

  typedef logic [WORD_ADDRESS_BITS-1:0] word_address_t;
  typedef logic [FILTERS-1:0][HASHES-1:0] segment_flags_t;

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
  // Units
  // ==========================================================================

  logic                                                        bloom_init_done;
  logic                                                        bloom_command_write_ready;
  logic                                                        bloom_command_set_done;
  logic                                                        bloom_command_set_failed;
  filter_flags_t                                               bloom_family;
  filter_flags_t                                               bloom_holds;
  filter_flags_t                                               filter_clearing;
  logic                                                        scrub_active;
  word_address_t                                               scrub_word;
  logic                                                        repair_valid;
  filter_t                                                     repair_filter;
  logic          [         HASHES-1:0]                         repair_segments;
  logic          [         HASHES-1:0]                         repair_copy_failed;
  logic                                                        repair_ready;
  logic                                                        repair_result_valid;
  filter_t                                                     repair_result_filter;
  logic          [         HASHES-1:0]                         repair_result_hard;
  logic                                                        shadow_scrub_read;
  logic          [        FILTERS-1:0][            HASHES-1:0] shadow_read_enable;
  word_address_t [         HASHES-1:0]                         shadow_read_address;
  logic          [        FILTERS-1:0][            HASHES-1:0] segment_write_enable;
  word_address_t [         HASHES-1:0]                         segment_write_address;
  logic          [         HASHES-1:0][FILTER_STORED_BITS-1:0] segment_write_data;
  parity_event_t                                               write_parity_event;
  logic          [COUNT_STEP_BITS-1:0]                         write_repairs;
  logic          [COUNT_STEP_BITS-1:0]                         write_hard;
  logic                                                        scrub_hard_valid;
  filter_t                                                     scrub_hard_filter;
  logic          [         HASHES-1:0]                         scrub_hard_segments;
  logic                                                        scrub_pass_done;

  logic                                                        copy_check_valid;
  word_address_t                                               copy_check_word;
  logic                                                        shadow_check_valid;
  word_address_t                                               shadow_check_word;
  logic          [                2:0]                         copy_read_q;
  word_address_t [                2:0]                         copy_word_q;
  logic                                                        shadow_read_q;
  word_address_t [                1:0]                         shadow_word_q;

  // Idle read cycles as in dmsn_bloom. A beat with no byte to probe leaves
  // the read ports to the scrub.
  logic                                                        probe_any;

  assign probe_any = hash_bloom_valid && (hash_bloom_window_valid != '0);

  dmsn_bloom_write #(
      .WORD_ADDRESS_BITS(WORD_ADDRESS_BITS)
  ) u_write (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .bloom_init_done          (bloom_init_done),
      .command_bloom_write_valid(command_valid),
      .command_bloom_write      (command),
      .bloom_command_write_ready(bloom_command_write_ready),
      .bloom_command_set_done   (bloom_command_set_done),
      .bloom_command_set_failed (bloom_command_set_failed),
      .bloom_family             (bloom_family),
      .bloom_holds              (bloom_holds),
      .filter_clearing          (filter_clearing),
      .scrub_word               (scrub_word),
      .repair_valid             (repair_valid),
      .repair_filter            (repair_filter),
      .repair_segments          (repair_segments),
      .repair_copy_failed       (repair_copy_failed),
      .repair_ready             (repair_ready),
      .repair_result_valid      (repair_result_valid),
      .repair_result_filter     (repair_result_filter),
      .repair_result_hard       (repair_result_hard),
      .shadow_scrub_request     (scrub_active),
      .shadow_scrub_read        (shadow_scrub_read),
      .shadow_read_enable       (shadow_read_enable),
      .shadow_read_address      (shadow_read_address),
      .shadow_a_read_data       (shadow_a_read_data),
      .shadow_b_read_data       (shadow_b_read_data),
      .segment_write_enable     (segment_write_enable),
      .segment_write_address    (segment_write_address),
      .segment_write_data       (segment_write_data),
      .write_parity_event       (write_parity_event),
      .write_repairs            (write_repairs),
      .write_hard               (write_hard)
  );

  dmsn_bloom_scrub #(
      .FILTER_COUNT     (FILTERS),
      .SEGMENTS         (HASHES),
      .WORD_ADDRESS_BITS(WORD_ADDRESS_BITS),
      .SETTLE_CYCLES    (SETTLE_CYCLES)
  ) u_scrub (
      .clk                 (clk),
      .rst_n               (rst_n),
      .scrub_enable        (scrub_enable),
      .init_done           (bloom_init_done),
      .scrub_active        (scrub_active),
      .scrub_word          (scrub_word),
      .copy_check_valid    (copy_check_valid),
      .copy_check_word     (copy_check_word),
      .copy_check_fail     (copy_fail),
      .shadow_check_valid  (shadow_check_valid),
      .shadow_check_word   (shadow_check_word),
      .shadow_check_fail   (shadow_fail),
      .filter_clearing     (filter_clearing),
      .repair_valid        (repair_valid),
      .repair_filter       (repair_filter),
      .repair_segments     (repair_segments),
      .repair_copy_failed  (repair_copy_failed),
      .repair_ready        (repair_ready),
      .repair_result_valid (repair_result_valid),
      .repair_result_filter(repair_result_filter),
      .repair_result_hard  (repair_result_hard),
      .scrub_hard_valid    (scrub_hard_valid),
      .scrub_hard_filter   (scrub_hard_filter),
      .scrub_hard_segments (scrub_hard_segments),
      .scrub_pass_done     (scrub_pass_done)
  );

  // State 0 is SCRUB_VISIT. The proof frontend does not resolve the label
  // through the hierarchy.
  dmsn_bloom_scrub_formal #(
      .WORD_ADDRESS_BITS(WORD_ADDRESS_BITS)
  ) u_formal (
      .clk                 (clk),
      .rst_n               (rst_n),
      .scrub_active        (scrub_active),
      .scrub_word          (scrub_word),
      .copy_idle           (!probe_any),
      .shadow_scrub_read   (shadow_scrub_read),
      .copy_check_valid    (copy_check_valid),
      .copy_check_fail     (copy_fail),
      .shadow_check_valid  (shadow_check_valid),
      .shadow_check_fail   (shadow_fail),
      .copy_read_valid     (copy_read_q),
      .copy_read_word      (copy_word_q),
      .shadow_read_valid   ({shadow_check_valid, shadow_read_q}),
      .shadow_read_word    (shadow_word_q),
      .scrub_visiting      (u_scrub.state == 2'd0),
      .scrub_failing       ((u_scrub.copy_failed | u_scrub.shadow_failed) != '0),
      .scrub_copy_seen     (u_scrub.copy_seen),
      .scrub_shadow_seen   (u_scrub.shadow_seen),
      .op_valid_s1         (u_write.op_valid_s1),
      .filter_s1           (u_write.filter_s1),
      .word_s1             (u_write.word_s1),
      .written_next        (u_write.written_next),
      .source              (u_write.source),
      .shadow_a_read_data  (shadow_a_read_data),
      .shadow_b_read_data  (shadow_b_read_data),
      .written_s2          (u_write.written_s2),
      .filter_s2           (u_write.filter_s2),
      .word_s2             (u_write.word_s2),
      .data_s2             (u_write.data_s2),
      .written_s3          (u_write.written_s3),
      .filter_s3           (u_write.filter_s3),
      .word_s3             (u_write.word_s3),
      .data_s3             (u_write.data_s3),
      .op_valid_s2         (u_write.op_valid_s2),
      .segment_write_enable(segment_write_enable),
      .segment_write_data  (segment_write_data),
      .sweep_write         (u_write.sweep_write)
  );

  // ==========================================================================
  // Scrub read pipelines of dmsn_bloom
  // ==========================================================================

  // A cycle with no probe read reads the pointer word in every copy, and
  // its check returns three cycles later. The shadow read returns its check
  // two cycles after the write path's scrub read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_read_q   <= '0;
      shadow_read_q <= 1'b0;
    end else begin
      copy_read_q   <= {copy_read_q[1:0], !probe_any && scrub_active};
      shadow_read_q <= shadow_scrub_read;
    end
    copy_word_q   <= {copy_word_q[1:0], scrub_word};
    shadow_word_q <= {shadow_word_q[0], scrub_word};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_check_valid <= 1'b0;
    end else begin
      shadow_check_valid <= shadow_read_q;
    end
  end

  assign copy_check_valid  = copy_read_q[2];
  assign copy_check_word   = copy_word_q[2];
  assign shadow_check_word = shadow_word_q[1];

  // ==========================================================================
  // Contracts
  // ==========================================================================

  // The command engine names only physical filters. The visit bound is
  // claimed for passes without a failing check, and the source property for
  // any check result and any shadow contents. Probe inputs, commands, the
  // scrub enable and the shadow read data are otherwise free in every cycle.
  always_comb begin
    if (rst_n) begin
      bloom_command_filter : assume (!command_valid || command.filter < filter_t'(FILTERS));
      bloom_no_failure :
      assume ((!copy_check_valid || copy_fail == '0) && (!shadow_check_valid || shadow_fail == '0));
    end
  end

  // ==========================================================================
  // Covers
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      cover_init_done : cover (bloom_init_done);
      cover_pass : cover (scrub_pass_done);
      cover_set_written : cover (bloom_command_set_done && !bloom_command_set_failed);
      cover_set_failed : cover (bloom_command_set_failed);
      cover_repair : cover (repair_result_valid && repair_result_hard == '0);
      cover_repair_hard : cover (repair_result_valid && repair_result_hard != '0);
      cover_scrub_hard : cover (scrub_hard_valid);
      cover_visit_bound : cover (u_formal.idle_count_q[0] == u_formal.VISIT_BOUND);
      cover_idle_empty_beat : cover (u_formal.idle && hash_bloom_valid);
      cover_resume : cover (u_formal.paused_q && scrub_active && scrub_pass_done);
      cover_forward :
      cover (u_write.op_valid_s1 && u_write.written_s2 != '0
                             && u_write.filter_s2 == u_write.filter_s1
                             && u_write.word_s2[0] == u_write.word_s1[0]);
    end
  end

endmodule
