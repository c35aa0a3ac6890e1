// ============================================================================
// dmsn_bloom_checker.sv : Bloom array assertions
// ============================================================================

module dmsn_bloom_checker
  import dmsn_pkg::*;
#(
    parameter int LATENCY = 4,
    parameter int WORDS   = SEGMENT_BITS / FILTER_WORD_BITS
) (
    input logic          clk,
    input logic          rst_n,
    input logic          bloom_init_done,
    input logic          hash_bloom_valid,
    input filter_map_t   hash_bloom_map,
    input probe_mask_t   hash_bloom_window_valid,
    input class_family_t hash_bloom_family,
    input logic          command_bloom_write_valid,
    input filter_write_t command_bloom_write,
    input logic          bloom_command_write_ready,
    input filter_flags_t bloom_family,
    input filter_flags_t bloom_holds,
    input logic          bloom_collector_valid,
    input logic          bloom_collector_fail,
    input logic          scrub_s2,
    input logic          sweep_write,
    input logic          set_write,
    input logic          clear_busy,
    input logic          clear_every,
    input filter_t       clear_filter,
    input logic          clear_done,

    // Set completions
    input logic bloom_command_set_done,
    input logic bloom_command_set_failed,

    // RAM ports
    input logic [FILTERS-1:0][HASHES-1:0] segment_write_enable,
    input logic [HASHES-1:0][$clog2(WORDS)-1:0] segment_write_address,
    input logic [HASHES-1:0][FILTER_STORED_BITS-1:0] segment_write_data,
    input logic [FILTERS-1:0][HASHES-1:0][FILTER_STORED_BITS-1:0] shadow_a_read_data,
    input logic [FILTERS-1:0][HASHES-1:0][FILTER_STORED_BITS-1:0] shadow_b_read_data,
    input logic [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0][FILTER_STORED_BITS-1:0] probe_data,
    input logic [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0][$clog2(
FILTER_WORD_BITS
)-1:0] probe_offset_s2,
    input logic [FILTERS-1:0][BEAT_BYTES-1:0] probe_enable_s2,
    input logic [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0] probe_bit,
    input logic valid_s2,
    input logic valid_s3,
    input logic [FILTERS-1:0][HASHES-1:0] segment_fail_s3,
    input logic [FILTERS-1:0][HASHES-1:0] written_s3,

    // Scrub and repairs
    input logic                               scrub_active,
    input logic           [$clog2(WORDS)-1:0] scrub_word,
    input logic                               copy_check_valid,
    input logic           [$clog2(WORDS)-1:0] copy_check_word,
    input logic                               shadow_check_valid,
    input logic           [$clog2(WORDS)-1:0] shadow_check_word,
    input logic                               repair_valid,
    input logic                               repair_ready,
    input filter_t                            repair_filter,
    input logic           [       HASHES-1:0] repair_segments,
    input logic                               repair_result_valid,
    input logic           [       HASHES-1:0] repair_result_hard,
    input logic                               scrub_hard_valid,
    input filter_t                            scrub_hard_filter,
    input logic           [       HASHES-1:0] scrub_hard_segments,
    input logic                               scrub_repairing,
    input logic                               scrub_waiting,
    input logic                               scrub_pass_done,
    input counter_steps_t                     bloom_counts,
    input causes_t                            bloom_causes,
    input parity_event_t                      bloom_regs_parity_event,

    // Shadow scrub reads and write sources
    input logic                                          shadow_scrub_read,
    input logic    [FILTERS-1:0][            HASHES-1:0] shadow_check_fail,
    input logic                                          write_op_s1,
    input filter_t                                       write_filter_s1,
    input logic    [ HASHES-1:0][     $clog2(WORDS)-1:0] write_word_s1,
    input logic    [ HASHES-1:0]                         write_next,
    input logic    [ HASHES-1:0][  FILTER_WORD_BITS-1:0] write_source,
    input logic    [ HASHES-1:0]                         write_written_s2,
    input filter_t                                       write_filter_s2,
    input logic    [ HASHES-1:0][     $clog2(WORDS)-1:0] write_word_s2,
    input logic    [ HASHES-1:0][FILTER_STORED_BITS-1:0] write_data_s2,
    input logic    [ HASHES-1:0]                         write_written_s3,
    input filter_t                                       write_filter_s3,
    input logic    [ HASHES-1:0][     $clog2(WORDS)-1:0] write_word_s3,
    input logic    [ HASHES-1:0][FILTER_STORED_BITS-1:0] write_data_s3
);

  localparam int WORD_ADDRESS_BITS = $clog2(WORDS);
  localparam int OFFSET_BITS = $clog2(FILTER_WORD_BITS);

  // A repair lands two cycles after it is taken, and a check returns two
  // cycles after its read
  localparam int REPAIR_BLIND = 4;

  typedef logic [FILTER_WORD_BITS-1:0] data_t;
  typedef logic [FILTER_STORED_BITS-1:0] word_t;
  typedef logic [WORD_ADDRESS_BITS-1:0] word_address_t;
  typedef logic [OFFSET_BITS-1:0] offset_t;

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
  // Ghost of sets and repairs
  // ==========================================================================

  // The ghost follows each set and repair from its accept, picks the source
  // of every segment from the RAM ports (a write to the same word in either
  // of the two cycles before the write, the newer first, else a passing
  // shadow, A first) and checks the word written. A failing shadow is never
  // a source.
  logic repair_accept;
  logic ghost_valid_s1;
  logic ghost_repair_s1;
  filter_t ghost_filter_s1;
  word_address_t [HASHES-1:0] ghost_word_s1;
  offset_t [HASHES-1:0] ghost_offset_s1;
  logic [HASHES-1:0] ghost_mask_s1;

  logic ghost_valid_s2;
  logic ghost_repair_s2;
  filter_t ghost_filter_s2;
  word_address_t [HASHES-1:0] ghost_word_s2;
  logic [HASHES-1:0] ghost_mask_s2;
  logic [HASHES-1:0] ghost_lost_s2;
  word_t [HASHES-1:0] ghost_data_s2;
  logic [HASHES-1:0] ghost_from_a_s2;
  logic [HASHES-1:0] ghost_from_b_s2;

  logic [FILTERS-1:0][HASHES-1:0] write_enable_q;
  word_address_t [HASHES-1:0] write_address_q;
  word_t [HASHES-1:0] write_data_q;

  assign repair_accept = repair_valid && repair_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghost_valid_s1 <= 1'b0;
      ghost_valid_s2 <= 1'b0;
      write_enable_q <= '0;
    end else begin
      ghost_valid_s1 <= set_accept || repair_accept;
      ghost_valid_s2 <= ghost_valid_s1;
      write_enable_q <= segment_write_enable;
    end
  end

  always_ff @(posedge clk) begin
    write_address_q <= segment_write_address;
    write_data_q    <= segment_write_data;
    if (set_accept) begin
      ghost_repair_s1 <= 1'b0;
      ghost_filter_s1 <= command_bloom_write.filter;
      ghost_mask_s1   <= '1;
      for (int segment = 0; segment < HASHES; segment++) begin
        ghost_word_s1[segment]   <= command_bloom_write.index[segment][HASH_BITS-1:OFFSET_BITS];
        ghost_offset_s1[segment] <= command_bloom_write.index[segment][OFFSET_BITS-1:0];
      end
    end else begin
      ghost_repair_s1 <= 1'b1;
      ghost_filter_s1 <= repair_filter;
      ghost_mask_s1   <= repair_segments;
      for (int segment = 0; segment < HASHES; segment++) begin
        ghost_word_s1[segment]   <= scrub_word;
        ghost_offset_s1[segment] <= '0;
      end
    end
  end

  word_t [HASHES-1:0] ghost_data;
  logic  [HASHES-1:0] ghost_lost;
  logic  [HASHES-1:0] ghost_from_a;
  logic  [HASHES-1:0] ghost_from_b;

  always_comb begin
    for (int segment = 0; segment < HASHES; segment++) begin
      word_t shadow_a;
      word_t shadow_b;
      data_t source;
      shadow_a = shadow_a_read_data[ghost_filter_s1][segment];
      shadow_b = shadow_b_read_data[ghost_filter_s1][segment];
      ghost_from_a[segment] = 1'b0;
      ghost_from_b[segment] = 1'b0;
      ghost_lost[segment] = 1'b0;
      if (segment_write_enable[ghost_filter_s1][segment]
          && segment_write_address[segment] == ghost_word_s1[segment]) begin
        source = segment_write_data[segment][FILTER_WORD_BITS-1:0];
      end else if (write_enable_q[ghost_filter_s1][segment]
                   && write_address_q[segment] == ghost_word_s1[segment]) begin
        source = write_data_q[segment][FILTER_WORD_BITS-1:0];
      end else if (!(^shadow_a)) begin
        source = shadow_a[FILTER_WORD_BITS-1:0];
        ghost_from_a[segment] = 1'b1;
      end else if (!(^shadow_b)) begin
        source = shadow_b[FILTER_WORD_BITS-1:0];
        ghost_from_b[segment] = 1'b1;
      end else begin
        source = '0;
        ghost_lost[segment] = ghost_mask_s1[segment];
      end
      if (!ghost_repair_s1) begin
        source |= data_t'(1) << ghost_offset_s1[segment];
      end
      ghost_data[segment] = {^source, source};
    end
  end

  always_ff @(posedge clk) begin
    ghost_repair_s2 <= ghost_repair_s1;
    ghost_filter_s2 <= ghost_filter_s1;
    ghost_word_s2   <= ghost_word_s1;
    ghost_mask_s2   <= ghost_mask_s1;
    ghost_data_s2   <= ghost_data;
    ghost_lost_s2   <= ghost_lost;
    ghost_from_a_s2 <= ghost_from_a;
    ghost_from_b_s2 <= ghost_from_b;
  end

  logic ghost_set_lost;
  logic [HASHES-1:0] ghost_written;
  logic ghost_write_match;

  always_comb begin
    ghost_set_lost = ghost_valid_s2 && !ghost_repair_s2 && (ghost_lost_s2 != '0);
    ghost_write_match = 1'b1;
    for (int segment = 0; segment < HASHES; segment++) begin
      ghost_written[segment] = ghost_valid_s2 && ghost_mask_s2[segment]
                             && !ghost_lost_s2[segment] && !ghost_set_lost;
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

  set_failed_on_lost_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    bloom_command_set_done |-> bloom_command_set_failed == ghost_set_lost);

  set_done_two_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) set_accept |-> ##2 bloom_command_set_done);

  set_done_only_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) bloom_command_set_done |-> $past(
      set_accept, 2
  ));

  set_failed_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    bloom_command_set_failed |-> bloom_command_set_done);

  // ==========================================================================
  // Scrub
  // ==========================================================================

  logic clearing_repair_filter;

  assign clearing_repair_filter = clear_busy && (clear_every || clear_filter == repair_filter);

  repair_not_under_clear :
  assert property (@(posedge clk) disable iff (!rst_n) repair_accept |-> !clearing_repair_filter);

  repair_not_with_set :
  assert property (@(posedge clk) disable iff (!rst_n) repair_accept |-> !set_accept);

  scrub_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_active |-> bloom_init_done);

  // Checks count toward a visit of the pointer word only when their reads
  // came after the last repair write
  logic [2:0] blind;
  logic copy_visited;
  logic shadow_visited;
  word_address_t scrub_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blind          <= '0;
      copy_visited   <= 1'b0;
      shadow_visited <= 1'b0;
      scrub_word_q   <= '0;
    end else begin
      scrub_word_q <= scrub_word;
      if (repair_accept) begin
        blind <= 3'(REPAIR_BLIND);
      end else if (blind != '0) begin
        blind <= blind - 1'b1;
      end
      if (repair_accept || scrub_word != scrub_word_q) begin
        copy_visited   <= 1'b0;
        shadow_visited <= 1'b0;
      end else if (blind == '0) begin
        copy_visited <= copy_visited || (copy_check_valid && copy_check_word == scrub_word);
        shadow_visited <= shadow_visited || (shadow_check_valid && shadow_check_word == scrub_word);
      end
    end
  end

  pointer_moves_after_visit :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_word != $past(
      scrub_word
  ) |-> $past(
      copy_visited && shadow_visited
  ));

  pointer_steps_by_one :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_word != $past(
      scrub_word
  ) |-> scrub_word == $past(
      scrub_word
  ) + 1'b1);

  pass_at_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_pass_done |=> scrub_word == '0);

  // ==========================================================================
  // Scrub visit bound
  // ==========================================================================

  // Every word counts the idle read cycles since the pointer last left it.
  // A cycle is idle when the read stage has no probe (no beat, or a beat with
  // no valid window) and the shadow ports read for the scrub. The bound ends
  // at the first failing check, because a repair waits for the write path,
  // and at the first pause of the scrub, because a paused scrub drops its
  // visit. The SymbiYosys proof has the same scope.
  localparam int VISIT_CYCLES = 5;
  localparam int VISIT_BOUND = WORDS * VISIT_CYCLES;
  localparam int VISIT_BITS = $clog2(VISIT_BOUND + 2);

  typedef logic [VISIT_BITS-1:0] visit_count_t;

  logic          scrub_idle;
  logic          scrub_failure_seen_q;
  logic          scrub_started_q;
  logic          scrub_paused_q;
  word_address_t scrub_pointer_q;
  visit_count_t  scrub_idle_count_q   [WORDS];
  logic          scrub_visit_ok;

  assign scrub_idle = scrub_active && !(hash_bloom_valid && hash_bloom_window_valid != '0)
                    && shadow_scrub_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_failure_seen_q <= 1'b0;
      scrub_started_q      <= 1'b0;
      scrub_paused_q       <= 1'b0;
      scrub_pointer_q      <= '0;
      for (int word = 0; word < WORDS; word++) begin
        scrub_idle_count_q[word] <= '0;
      end
    end else begin
      if ((copy_check_valid && segment_fail_s3 != '0)
          || (shadow_check_valid && shadow_check_fail != '0)) begin
        scrub_failure_seen_q <= 1'b1;
      end
      if (scrub_active) begin
        scrub_started_q <= 1'b1;
      end else if (scrub_started_q) begin
        scrub_paused_q <= 1'b1;
      end
      scrub_pointer_q <= scrub_word;
      for (int word = 0; word < WORDS; word++) begin
        if (scrub_pointer_q == word_address_t'(word) && scrub_word != word_address_t'(word)) begin
          scrub_idle_count_q[word] <= visit_count_t'(scrub_idle);
        end else if (scrub_idle && scrub_idle_count_q[word] != '1) begin
          scrub_idle_count_q[word] <= scrub_idle_count_q[word] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    scrub_visit_ok = 1'b1;
    for (int word = 0; word < WORDS; word++) begin
      if (scrub_idle_count_q[word] > visit_count_t'(VISIT_BOUND)) begin
        scrub_visit_ok = 1'b0;
      end
    end
  end

  bloom_scrub_visit :
  assert property (@(posedge clk) disable iff (!rst_n || scrub_failure_seen_q || scrub_paused_q)
    scrub_visit_ok);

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
  // Counters and parity events
  // ==========================================================================

  logic parity_counted;

  assign parity_counted = bloom_counts[COUNT_PROBE_PARITY] != '0
                        || bloom_counts[COUNT_FILTER_REPAIRS] != '0
                        || bloom_counts[COUNT_FILTER_HARD] != '0;

  causes_follow_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    bloom_causes[CAUSE_PARITY_CORRECTED] == (bloom_counts[COUNT_FILTER_REPAIRS] != '0)
    && bloom_causes[CAUSE_PARITY_HARD] == (bloom_counts[COUNT_FILTER_HARD] != '0));

  event_with_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    bloom_regs_parity_event.valid == parity_counted);

  // ==========================================================================
  // Hard errors
  // ==========================================================================

  // The ghost gives the sets and repairs that lose a segment, and the scrub
  // gives the segments failing again after their repair. A set counts once
  // in FILTER_HARD and the others once a segment. The event of the next
  // cycle must be one of them, which is stricter than the interface, where
  // the choice among one cycle's events is free.
  localparam int SEGMENT_INDEX_BITS = $clog2(HASHES);

  typedef logic [SEGMENT_INDEX_BITS-1:0] segment_t;
  typedef logic [PARITY_LOCATION_BITS-1:0] location_t;
  typedef logic [FILTERS-1:0][HASHES-1:0] segment_flags_t;
  typedef logic [COUNT_STEP_BITS-1:0] step_t;

  function automatic location_t location_of(input filter_t filter, input segment_t segment,
                                            input word_address_t word);
    location_t location;
    location        = '0;
    location[13:10] = 4'(filter);
    location[9:7]   = 3'(segment);
    location[6:0]   = 7'(word);
    return location;
  endfunction

  function automatic step_t segments_in(input logic [HASHES-1:0] mask);
    step_t count;
    count = '0;
    for (int segment = 0; segment < HASHES; segment++) begin
      count += step_t'(mask[segment]);
    end
    return count;
  endfunction

  logic set_hard;
  logic repair_hard;
  location_t set_hard_location;
  step_t hard_step;

  always_comb begin
    set_hard = ghost_set_lost;
    repair_hard = ghost_valid_s2 && ghost_repair_s2 && ghost_lost_s2 != '0;
    set_hard_location = '0;
    for (int segment = HASHES - 1; segment >= 0; segment--) begin
      if (ghost_lost_s2[segment]) begin
        set_hard_location =
            location_of(ghost_filter_s2, segment_t'(segment), ghost_word_s2[segment]);
      end
    end
    hard_step = step_t'(set_hard);
    if (repair_hard) begin
      hard_step += segments_in(ghost_lost_s2);
    end
    if (scrub_hard_valid) begin
      hard_step += segments_in(scrub_hard_segments);
    end
  end

  // Hard errors of the previous cycle
  logic                       set_hard_q;
  location_t                  set_hard_location_q;
  logic                       repair_hard_q;
  filter_t                    repair_hard_filter_q;
  logic          [HASHES-1:0] repair_hard_segments_q;
  word_address_t [HASHES-1:0] repair_hard_word_q;
  logic                       again_hard_q;
  filter_t                    again_hard_filter_q;
  logic          [HASHES-1:0] again_hard_segments_q;
  word_address_t              again_hard_word_q;
  step_t                      hard_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_hard_q    <= 1'b0;
      repair_hard_q <= 1'b0;
      again_hard_q  <= 1'b0;
      hard_step_q   <= '0;
    end else begin
      set_hard_q    <= set_hard;
      repair_hard_q <= repair_hard;
      again_hard_q  <= scrub_hard_valid;
      hard_step_q   <= hard_step;
    end
  end

  always_ff @(posedge clk) begin
    set_hard_location_q    <= set_hard_location;
    repair_hard_filter_q   <= ghost_filter_s2;
    repair_hard_segments_q <= ghost_lost_s2;
    repair_hard_word_q     <= ghost_word_s2;
    again_hard_filter_q    <= scrub_hard_filter;
    again_hard_segments_q  <= scrub_hard_segments;
    again_hard_word_q      <= scrub_word;
  end

  // Logged event and the location it names
  parity_event_t logged;
  segment_t      logged_segment;
  logic          logged_hard;
  logic          repair_hard_match;
  logic          again_hard_match;

  always_comb begin
    logged = bloom_regs_parity_event;
    logged_segment = logged.location[9:7];
    logged_hard = logged.valid && logged.kind inside {PARITY_HARD, PARITY_ON_SET};
    repair_hard_match = repair_hard_q && repair_hard_segments_q[logged_segment]
        && logged.location == location_of(repair_hard_filter_q, logged_segment,
                                          repair_hard_word_q[logged_segment]);
    again_hard_match = again_hard_q && again_hard_segments_q[logged_segment]
        && logged.location == location_of(again_hard_filter_q, logged_segment, again_hard_word_q);
  end

  filter_hard_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    bloom_counts[COUNT_FILTER_HARD] == hard_step_q);

  hard_error_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
    set_hard_q || repair_hard_q || again_hard_q |-> logged_hard);

  set_hard_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
    logged.valid && logged.kind == PARITY_ON_SET |->
      set_hard_q && logged.array == PARITY_SHADOW && logged.location == set_hard_location_q);

  repair_hard_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
    logged.valid && logged.kind == PARITY_HARD && logged.array == PARITY_SHADOW
      |-> repair_hard_match);

  again_hard_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
    logged.valid && logged.kind == PARITY_HARD && logged.array != PARITY_SHADOW |->
      logged.array == PARITY_FILTER && again_hard_match);

  // A segment is hard after its repair only when a repair wrote it at the
  // pointer word and a later check of the word failed in it. Checks whose
  // reads came before the last repair write are blind.
  segment_flags_t repaired_here_q;
  segment_flags_t failed_again_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repaired_here_q <= '0;
      failed_again_q  <= '0;
    end else if (scrub_word != scrub_word_q) begin
      repaired_here_q <= '0;
      failed_again_q  <= '0;
    end else begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        for (int segment = 0; segment < HASHES; segment++) begin
          if (ghost_written[segment] && ghost_repair_s2
              && ghost_filter_s2 == filter_t'(filter)) begin
            repaired_here_q[filter][segment] <= 1'b1;
          end
          if (repaired_here_q[filter][segment] && blind == '0
              && ((copy_check_valid && copy_check_word == scrub_word
                   && segment_fail_s3[filter][segment])
                  || (shadow_check_valid && shadow_check_word == scrub_word
                      && shadow_check_fail[filter][segment]))) begin
            failed_again_q[filter][segment] <= 1'b1;
          end
        end
      end
    end
  end

  hard_after_own_repair :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_hard_valid |-> (scrub_hard_segments & ~failed_again_q[scrub_hard_filter]) == '0);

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

  family_b_probe :
  cover property (@(posedge clk) disable iff (!rst_n) hash_bloom_valid && family_b_probed);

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

  beat_failing_to_collector :
  cover property (@(posedge clk) disable iff (!rst_n) bloom_collector_valid && bloom_collector_fail);

  probe_forced_hit :
  cover property (@(posedge clk) disable iff (!rst_n) valid_s2 && probe_forced);

  probe_failed_while_written :
  cover property (@(posedge clk) disable iff (!rst_n)
    valid_s3 && (segment_fail_s3 & written_s3) != '0);

  repair_from_shadow_a :
  cover property (@(posedge clk) disable iff (!rst_n)
    ghost_valid_s2 && ghost_repair_s2 && (ghost_mask_s2 & ghost_from_a_s2) != '0);

  repair_from_shadow_b :
  cover property (@(posedge clk) disable iff (!rst_n)
    ghost_valid_s2 && ghost_repair_s2 && (ghost_mask_s2 & ghost_from_b_s2) != '0);

  hard_both_shadows :
  cover property (@(posedge clk) disable iff (!rst_n)
    repair_result_valid && repair_result_hard != '0);

  hard_after_repair :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_hard_valid);

  set_failed :
  cover property (@(posedge clk) disable iff (!rst_n) bloom_command_set_failed);

  // A set and a repair of one word follow each other through the pipeline
  logic repair_meets_set;

  always_comb begin
    repair_meets_set = 1'b0;
    for (int segment = 0; segment < HASHES; segment++) begin
      if (ghost_valid_s1 && ghost_valid_s2 && ghost_repair_s1 != ghost_repair_s2
          && ghost_filter_s1 == ghost_filter_s2 && ghost_mask_s1[segment]
          && ghost_mask_s2[segment] && ghost_word_s1[segment] == ghost_word_s2[segment]) begin
        repair_meets_set = 1'b1;
      end
    end
  end

  repair_and_set_same_word :
  cover property (@(posedge clk) disable iff (!rst_n) repair_meets_set);

  scrub_waits_for_clear :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_waiting);

  scrub_pass_completed :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_pass_done);

  set_hard_logged_once :
  cover property (@(posedge clk) disable iff (!rst_n)
    set_hard_q && logged.valid && logged.kind == PARITY_ON_SET);

  repair_hard_logged_here :
  cover property (@(posedge clk) disable iff (!rst_n)
    repair_hard_q && logged.valid && logged.kind == PARITY_HARD && repair_hard_match);

  again_hard_logged_here :
  cover property (@(posedge clk) disable iff (!rst_n)
    again_hard_q && logged.valid && logged.kind == PARITY_HARD && again_hard_match);

  filter_hard_step :
  cover property (@(posedge clk) disable iff (!rst_n)
    hard_step_q != '0 && bloom_counts[COUNT_FILTER_HARD] == hard_step_q);

  hard_after_checked_repair :
  cover property (@(posedge clk) disable iff (!rst_n)
    scrub_hard_valid && (scrub_hard_segments & failed_again_q[scrub_hard_filter]) != '0);

  // ==========================================================================
  // Reset covers
  // ==========================================================================

  // These take no disable iff, because the reset itself is the event. Reset
  // is asserted between two clock edges, so the sequence holds when the last
  // edge before it saw the repair under way. The first edge after power-on
  // always samples rst_n low, so a random start state is never counted.
  logic repair_in_progress;

  assign repair_in_progress = scrub_repairing || (ghost_valid_s1 && ghost_repair_s1)
                            || (ghost_valid_s2 && ghost_repair_s2);

  reset_during_repair :
  cover property (@(posedge clk) rst_n && repair_in_progress ##1 !rst_n);

  reset_during_repair_write :
  cover property (@(posedge clk)
    rst_n && ((ghost_valid_s1 && ghost_repair_s1) || (ghost_valid_s2 && ghost_repair_s2))
    ##1 !rst_n);

endmodule

bind dmsn_bloom dmsn_bloom_checker u_bloom_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .bloom_init_done          (bloom_init_done),
    .hash_bloom_valid         (hash_bloom_valid),
    .hash_bloom_map           (hash_bloom_beat.meta.map),
    .hash_bloom_window_valid  (hash_bloom_window_valid),
    .hash_bloom_family        (hash_bloom_family),
    .command_bloom_write_valid(command_bloom_write_valid),
    .command_bloom_write      (command_bloom_write),
    .bloom_command_write_ready(bloom_command_write_ready),
    .bloom_family             (bloom_family),
    .bloom_holds              (bloom_holds),
    .bloom_collector_valid    (bloom_collector_valid),
    .bloom_collector_fail     (bloom_collector_fail),
    .scrub_s2                 (scrub_s2),
    .sweep_write              (u_write.sweep_write),
    .set_write                (u_write.op_valid_s2),
    .clear_busy               (u_write.clear_busy),
    .clear_every              (u_write.clear_every),
    .clear_filter             (u_write.clear_filter),
    .clear_done               (u_write.clear_done),
    .bloom_command_set_done   (bloom_command_set_done),
    .bloom_command_set_failed (bloom_command_set_failed),
    .segment_write_enable     (segment_write_enable),
    .segment_write_address    (segment_write_address),
    .segment_write_data       (segment_write_data),
    .shadow_a_read_data       (shadow_a_read_data),
    .shadow_b_read_data       (shadow_b_read_data),
    .probe_data               (probe_data),
    .probe_offset_s2          (probe_offset_s2),
    .probe_enable_s2          (probe_enable_s2),
    .probe_bit                (probe_bit),
    .valid_s2                 (valid_s2),
    .valid_s3                 (valid_s3),
    .segment_fail_s3          (segment_fail_s3),
    .written_s3               (written_s3),
    .scrub_active             (scrub_active),
    .scrub_word               (scrub_word),
    .copy_check_valid         (scrub_s3),
    .copy_check_word          (scrub_word_s3),
    .shadow_check_valid       (shadow_check_valid),
    .shadow_check_word        (shadow_check_word),
    .repair_valid             (repair_valid),
    .repair_ready             (repair_ready),
    .repair_filter            (repair_filter),
    .repair_segments          (repair_segments),
    .repair_result_valid      (repair_result_valid),
    .repair_result_hard       (repair_result_hard),
    .scrub_hard_valid         (scrub_hard_valid),
    .scrub_hard_filter        (scrub_hard_filter),
    .scrub_hard_segments      (scrub_hard_segments),
    .scrub_repairing          (u_scrub.state != '0),
    .scrub_waiting            (u_scrub.deferred != '0),
    .scrub_pass_done          (scrub_pass_done),
    .bloom_counts             (bloom_counts),
    .bloom_causes             (bloom_causes),
    .bloom_regs_parity_event  (bloom_regs_parity_event),
    .shadow_scrub_read        (u_write.shadow_scrub_read),
    .shadow_check_fail        (shadow_check_fail),
    .write_op_s1              (u_write.op_valid_s1),
    .write_filter_s1          (u_write.filter_s1),
    .write_word_s1            (u_write.word_s1),
    .write_next               (u_write.written_next),
    .write_source             (u_write.source),
    .write_written_s2         (u_write.written_s2),
    .write_filter_s2          (u_write.filter_s2),
    .write_word_s2            (u_write.word_s2),
    .write_data_s2            (u_write.data_s2),
    .write_written_s3         (u_write.written_s3),
    .write_filter_s3          (u_write.filter_s3),
    .write_word_s3            (u_write.word_s3),
    .write_data_s3            (u_write.data_s3)
);
