// ============================================================================
// dmsn_bloom_checker.sv : Bloom array assertions
// ============================================================================

module dmsn_bloom_checker
  import dmsn_pkg::*;
#(
    parameter int LATENCY = 4,
    parameter int WORDS   = SEGMENT_BITS / 64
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
    input logic          sweep_write,
    input logic          set_write,
    input logic          clear_busy,
    input logic          clear_every,
    input filter_t       clear_filter,
    input logic          clear_done
);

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
    .sweep_write              (u_write.sweep_write),
    .set_write                (u_write.set_valid_s2),
    .clear_busy               (u_write.clear_busy),
    .clear_every              (u_write.clear_every),
    .clear_filter             (u_write.clear_filter),
    .clear_done               (u_write.clear_done)
);
