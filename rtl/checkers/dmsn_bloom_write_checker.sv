// ============================================================================
// dmsn_bloom_write_checker.sv : Bloom filter write, clear and family assertions
// ============================================================================

module dmsn_bloom_write_checker
  import dmsn_pkg::*;
#(
    parameter int WORDS = SEGMENT_BITS / FILTER_WORD_BITS
) (
    input logic          clk,
    input logic          rst_n,
    input logic          bloom_init_done,
    input logic          command_bloom_write_valid,
    input filter_write_t command_bloom_write,
    input logic          bloom_command_write_ready,
    input filter_flags_t bloom_family,
    input filter_flags_t bloom_holds,
    input logic          sweep_write,
    input logic          set_write,
    input logic          clear_busy,
    input logic          clear_every,
    input filter_t       clear_filter,
    input logic          clear_done,

    // Repairs at the scrub word
    input logic    [$clog2(WORDS)-1:0] scrub_word,
    input logic                        repair_valid,
    input logic                        repair_ready,
    input filter_t                     repair_filter,
    input logic    [       HASHES-1:0] repair_segments,

    // RAM ports
    input logic [FILTERS-1:0][            HASHES-1:0]                         segment_write_enable,
    input logic [ HASHES-1:0][     $clog2(WORDS)-1:0]                         segment_write_address,
    input logic [ HASHES-1:0][FILTER_STORED_BITS-1:0]                         segment_write_data,
    input logic [FILTERS-1:0][            HASHES-1:0][FILTER_STORED_BITS-1:0] shadow_a_read_data,
    input logic [FILTERS-1:0][            HASHES-1:0][FILTER_STORED_BITS-1:0] shadow_b_read_data,

    // Write sources
    input logic                                         write_op_s1,
    input filter_t                                      write_filter_s1,
    input logic    [HASHES-1:0][     $clog2(WORDS)-1:0] write_word_s1,
    input logic    [HASHES-1:0]                         write_next,
    input logic    [HASHES-1:0][  FILTER_WORD_BITS-1:0] write_source,
    input logic    [HASHES-1:0]                         write_written_s2,
    input filter_t                                      write_filter_s2,
    input logic    [HASHES-1:0][     $clog2(WORDS)-1:0] write_word_s2,
    input logic    [HASHES-1:0][FILTER_STORED_BITS-1:0] write_data_s2,
    input logic    [HASHES-1:0]                         write_written_s3,
    input filter_t                                      write_filter_s3,
    input logic    [HASHES-1:0][     $clog2(WORDS)-1:0] write_word_s3,
    input logic    [HASHES-1:0][FILTER_STORED_BITS-1:0] write_data_s3
);

  typedef logic [FILTER_STORED_BITS-1:0] word_t;

  // ==========================================================================
  // Write port
  // ==========================================================================

  dmsn_handshake_checker #(
      .WIDTH($bits(filter_write_t))
  ) u_write_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (command_bloom_write_valid),
      .ready  (bloom_command_write_ready),
      .payload(command_bloom_write)
  );

  logic write_accept;
  logic set_valid;
  logic set_accept;
  logic family_accept;
  logic clearing_set_filter;

  assign write_accept = command_bloom_write_valid && bloom_command_write_ready;
  assign set_valid = command_bloom_write_valid && (command_bloom_write.op == FILTER_SET);
  assign set_accept = write_accept && (command_bloom_write.op == FILTER_SET);
  assign family_accept = write_accept && (command_bloom_write.op == FILTER_FAMILY);
  assign clearing_set_filter =
      clear_busy && (clear_every || clear_filter == command_bloom_write.filter);

  write_op_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_bloom_write_valid |->
      command_bloom_write.op inside {FILTER_SET, FILTER_CLEAR, FILTER_FAMILY});

  write_filter_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_bloom_write_valid |-> command_bloom_write.filter < filter_t'(FILTERS));

  ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !bloom_init_done |-> !bloom_command_write_ready);

  sweep_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear_every |-> ##[1:WORDS+3] bloom_command_write_ready);

  write_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(sweep_write && set_write));

  // ==========================================================================
  // Background clear
  // ==========================================================================

  // After the reset sweep only a clear of another filter waits
  held_only_by_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_bloom_write_valid && !bloom_command_write_ready && !clear_every |->
      command_bloom_write.op == FILTER_CLEAR && clear_busy
      && command_bloom_write.filter != clear_filter);

  set_family_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_bloom_write_valid && command_bloom_write.op != FILTER_CLEAR
    && clear_busy && !clear_every |-> bloom_command_write_ready);

  no_set_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) set_accept |-> !clearing_set_filter);

  sweep_progress :
  assert property (@(posedge clk) disable iff (!rst_n) clear_busy && !set_write |-> sweep_write);

  // ==========================================================================
  // Repairs
  // ==========================================================================

  logic repair_accept;
  logic clearing_repair_filter;

  assign repair_accept = repair_valid && repair_ready;
  assign clearing_repair_filter = clear_busy && (clear_every || clear_filter == repair_filter);

  repair_not_under_clear :
  assert property (@(posedge clk) disable iff (!rst_n) repair_accept |-> !clearing_repair_filter);

  // ==========================================================================
  // Words written by sets and repairs
  // ==========================================================================

  // The same ghost as the filter array's parity checker, on the same nets.
  // Every segment write outside a clear sweep must be one that the ghost
  // expects, with the word and data it gives.
  logic                                    ghost_valid_s1;
  logic                                    ghost_repair_s1;
  filter_t                                 ghost_filter_s1;
  logic    [HASHES-1:0][$clog2(WORDS)-1:0] ghost_word_s1;
  logic    [HASHES-1:0]                    ghost_mask_s1;
  logic                                    ghost_valid_s2;
  logic                                    ghost_repair_s2;
  filter_t                                 ghost_filter_s2;
  logic    [HASHES-1:0][$clog2(WORDS)-1:0] ghost_word_s2;
  logic    [HASHES-1:0]                    ghost_mask_s2;
  logic    [HASHES-1:0]                    ghost_lost_s2;
  word_t   [HASHES-1:0]                    ghost_data_s2;
  logic    [HASHES-1:0]                    ghost_from_a_s2;
  logic    [HASHES-1:0]                    ghost_from_b_s2;
  logic                                    ghost_set_lost;
  logic    [HASHES-1:0]                    ghost_written;
  logic                                    ghost_write_match;

  dmsn_bloom_parity_ghost #(
      .WORDS(WORDS)
  ) u_ghost (
      .clk                  (clk),
      .rst_n                (rst_n),
      .set_accept           (set_accept),
      .command_bloom_write  (command_bloom_write),
      .repair_accept        (repair_accept),
      .repair_filter        (repair_filter),
      .repair_segments      (repair_segments),
      .scrub_word           (scrub_word),
      .segment_write_enable (segment_write_enable),
      .segment_write_address(segment_write_address),
      .segment_write_data   (segment_write_data),
      .shadow_a_read_data   (shadow_a_read_data),
      .shadow_b_read_data   (shadow_b_read_data),
      .ghost_valid_s1       (ghost_valid_s1),
      .ghost_repair_s1      (ghost_repair_s1),
      .ghost_filter_s1      (ghost_filter_s1),
      .ghost_word_s1        (ghost_word_s1),
      .ghost_mask_s1        (ghost_mask_s1),
      .ghost_valid_s2       (ghost_valid_s2),
      .ghost_repair_s2      (ghost_repair_s2),
      .ghost_filter_s2      (ghost_filter_s2),
      .ghost_word_s2        (ghost_word_s2),
      .ghost_mask_s2        (ghost_mask_s2),
      .ghost_lost_s2        (ghost_lost_s2),
      .ghost_data_s2        (ghost_data_s2),
      .ghost_from_a_s2      (ghost_from_a_s2),
      .ghost_from_b_s2      (ghost_from_b_s2),
      .ghost_set_lost       (ghost_set_lost),
      .ghost_written        (ghost_written)
  );

  always_comb begin
    ghost_write_match = 1'b1;
    for (int segment = 0; segment < HASHES; segment++) begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        if (!sweep_write && segment_write_enable[filter][segment]
            != (ghost_written[segment] && ghost_filter_s2 == filter_t'(filter))) begin
          ghost_write_match = 1'b0;
        end
      end
      if (ghost_written[segment] && !sweep_write
          && (segment_write_address[segment] != ghost_word_s2[segment]
              || segment_write_data[segment] != ghost_data_s2[segment])) begin
        ghost_write_match = 1'b0;
      end
    end
  end

  write_from_passing_word :
  assert property (@(posedge clk) disable iff (!rst_n) ghost_write_match);

  // The fields that only the parity checker reads
  wire ghost_unused;
  assign ghost_unused = ^{ghost_valid_s1, ghost_repair_s1, ghost_filter_s1, ghost_word_s1,
                          ghost_mask_s1, ghost_valid_s2, ghost_repair_s2, ghost_mask_s2,
                          ghost_lost_s2, ghost_from_a_s2, ghost_from_b_s2, ghost_set_lost};

  // ==========================================================================
  // Families and holds-bits flags
  // ==========================================================================

  set_family_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    set_valid |-> command_bloom_write.family == bloom_family[command_bloom_write.filter]);

  // Holds is set by a set and cleared by the end of a clear, and a set taken
  // in the cycle of the clear's last write wins
  filter_flags_t filter_set;
  filter_flags_t filter_cleared;
  filter_flags_t family_q;
  filter_flags_t holds_q;
  filter_flags_t set_q;
  filter_flags_t cleared_q;

  always_comb begin
    for (int filter = 0; filter < FILTERS; filter++) begin
      filter_set[filter] = set_accept && command_bloom_write.filter == filter_t'(filter);
      filter_cleared[filter] = clear_done && (clear_every || clear_filter == filter_t'(filter));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      family_q  <= '0;
      holds_q   <= '0;
      set_q     <= '0;
      cleared_q <= '0;
    end else begin
      family_q  <= bloom_family;
      holds_q   <= bloom_holds;
      set_q     <= filter_set;
      cleared_q <= filter_cleared;
    end
  end

  holds_follow_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    bloom_holds == (set_q | (holds_q & ~cleared_q)));

  family_change_empty :
  assert property (@(posedge clk) disable iff (!rst_n) ((bloom_family ^ family_q) & holds_q) == '0);

  // ==========================================================================
  // Initialization
  // ==========================================================================

  init_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) bloom_init_done |=> bloom_init_done);

  // ==========================================================================
  // Write sources
  // ==========================================================================

  // The word taken for each written segment is the newest forwarded write,
  // else shadow A when its parity passes, else shadow B. It must pass, and
  // its data bits must be the source of the merge.
  word_t [HASHES-1:0] source_shadow_a;
  word_t [HASHES-1:0] source_shadow_b;
  word_t [HASHES-1:0] source_taken;
  logic  [HASHES-1:0] source_ok;

  always_comb begin
    for (int segment = 0; segment < HASHES; segment++) begin
      source_shadow_a[segment] = '0;
      source_shadow_b[segment] = '0;
      for (int filter = 0; filter < FILTERS; filter++) begin
        if (write_filter_s1 == filter_t'(filter)) begin
          source_shadow_a[segment] = shadow_a_read_data[filter][segment];
          source_shadow_b[segment] = shadow_b_read_data[filter][segment];
        end
      end

      if (write_written_s2[segment] && write_filter_s2 == write_filter_s1
          && write_word_s2[segment] == write_word_s1[segment]) begin
        source_taken[segment] = write_data_s2[segment];
      end else if (write_written_s3[segment] && write_filter_s3 == write_filter_s1
                   && write_word_s3[segment] == write_word_s1[segment]) begin
        source_taken[segment] = write_data_s3[segment];
      end else if (!(^source_shadow_a[segment])) begin
        source_taken[segment] = source_shadow_a[segment];
      end else begin
        source_taken[segment] = source_shadow_b[segment];
      end

      source_ok[segment] = !(write_op_s1 && write_next[segment])
                        || (!(^source_taken[segment])
                            && write_source[segment] == source_taken[segment][FILTER_WORD_BITS-1:0]);
    end
  end

  bloom_write_source :
  assert property (@(posedge clk) disable iff (!rst_n) source_ok == '1);

  logic [HASHES-1:0] segment_written;

  always_comb begin
    segment_written = '0;
    for (int segment = 0; segment < HASHES; segment++) begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        segment_written[segment] |= segment_write_enable[filter][segment];
      end
    end
  end

  for (genvar segment = 0; segment < HASHES; segment++) begin : g_write_parity
    bloom_write_parity :
    assert property (@(posedge clk) disable iff (!rst_n)
      segment_written[segment] |-> !(^segment_write_data[segment]));
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  set_during_clear :
  cover property (@(posedge clk) disable iff (!rst_n) set_accept && clear_busy);

  family_to_b :
  cover property (@(posedge clk) disable iff (!rst_n)
    family_accept && command_bloom_write.family == FAMILY_B
    && bloom_family[command_bloom_write.filter] == FAMILY_A);

  clear_completed :
  cover property (@(posedge clk) disable iff (!rst_n) clear_done && !clear_every);

endmodule

bind dmsn_bloom_write dmsn_bloom_write_checker u_bloom_write_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .bloom_init_done          (bloom_init_done),
    .command_bloom_write_valid(command_bloom_write_valid),
    .command_bloom_write      (command_bloom_write),
    .bloom_command_write_ready(bloom_command_write_ready),
    .bloom_family             (bloom_family),
    .bloom_holds              (bloom_holds),
    .sweep_write              (sweep_write),
    .set_write                (op_valid_s2),
    .clear_busy               (clear_busy),
    .clear_every              (clear_every),
    .clear_filter             (clear_filter),
    .clear_done               (clear_done),
    .scrub_word               (scrub_word),
    .repair_valid             (repair_valid),
    .repair_ready             (repair_ready),
    .repair_filter            (repair_filter),
    .repair_segments          (repair_segments),
    .segment_write_enable     (segment_write_enable),
    .segment_write_address    (segment_write_address),
    .segment_write_data       (segment_write_data),
    .shadow_a_read_data       (shadow_a_read_data),
    .shadow_b_read_data       (shadow_b_read_data),
    .write_op_s1              (op_valid_s1),
    .write_filter_s1          (filter_s1),
    .write_word_s1            (word_s1),
    .write_next               (written_next),
    .write_source             (source),
    .write_written_s2         (written_s2),
    .write_filter_s2          (filter_s2),
    .write_word_s2            (word_s2),
    .write_data_s2            (data_s2),
    .write_written_s3         (written_s3),
    .write_filter_s3          (filter_s3),
    .write_word_s3            (word_s3),
    .write_data_s3            (data_s3)
);
