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
    input logic          command_bloom_write_valid,
    input filter_write_t command_bloom_write,
    input logic          bloom_command_write_ready,
    input logic          bloom_collector_valid,
    input logic          sweep_write,
    input logic          set_write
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

  write_op_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_bloom_write_valid |->
      command_bloom_write.op inside {FILTER_SET, FILTER_CLEAR});

  write_filter_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_bloom_write_valid |-> command_bloom_write.filter < filter_t'(FILTERS));

  ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !bloom_init_done |-> !bloom_command_write_ready);

  sweep_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
    !bloom_command_write_ready |-> ##[1:WORDS+3] bloom_command_write_ready);

  write_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(sweep_write && set_write));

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

  map_is_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) hash_bloom_valid |-> map_legal);

  beat_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
    hash_bloom_valid |-> ##LATENCY bloom_collector_valid);

  no_beat_made :
  assert property (@(posedge clk) disable iff (!rst_n)
    !hash_bloom_valid |-> ##LATENCY !bloom_collector_valid);

endmodule

bind dmsn_bloom dmsn_bloom_checker u_bloom_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .bloom_init_done          (bloom_init_done),
    .hash_bloom_valid         (hash_bloom_valid),
    .hash_bloom_map           (hash_bloom_beat.meta.map),
    .command_bloom_write_valid(command_bloom_write_valid),
    .command_bloom_write      (command_bloom_write),
    .bloom_command_write_ready(bloom_command_write_ready),
    .bloom_collector_valid    (bloom_collector_valid),
    .sweep_write              (u_write.sweep_write),
    .set_write                (u_write.set_valid_s2)
);
