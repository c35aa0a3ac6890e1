// ============================================================================
// dmsn_flow_context.sv : flow context lookup, forwarding, class and tail update
// ============================================================================

module dmsn_flow_context
  import dmsn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic context_ingress_init_done,

    // Reassembly enable of the cycle that accepted the beat at stage 3, and
    // the hold window
    input logic ingress_context_reassembly_s3,
    input seq_t ingress_context_hold_window,

    // Beat at ingress stage 1
    input logic                          ingress_context_valid_s1,
    input logic                          ingress_context_first_s1,
    input logic                          ingress_context_last_s1,
    input logic                          ingress_context_read_s1,
    input logic                          ingress_context_stream_s1,
    input logic    [      FLOW_BITS-1:0] ingress_context_flow_s1,
    input logic    [       SEQ_BITS-1:0] ingress_context_seq_s1,
    input length_t                       ingress_context_length_s1,
    input seq_t                          ingress_context_tcp_length_s1,
    input logic                          ingress_context_cut_s1,
    input logic    [BEAT_COUNT_BITS-1:0] ingress_context_count_s1,

    // Beat at ingress stage 3
    input beat_data_t ingress_context_data_s3,
    input logic       ingress_context_divert_s3,

    // Class of a first beat at stage 3
    output logic context_ingress_zero_s3,
    output logic context_ingress_ahead_s3,
    output logic context_ingress_ahead_any_s3,
    output seq_t context_ingress_tcp_end_s3,

    // Packet context at ingress stage 4
    output carry_t                  context_ingress_carried_s4,
    output logic                    context_ingress_gap_s4,
    output byte_t  [TAIL_BYTES-1:0] context_ingress_tail_s4,
    output logic                    context_ingress_gap_event,
    output logic                    context_ingress_after_valid_s4,
    output seq_t                    context_ingress_after_seq_s4
);

  localparam int SHIFTS = BEAT_BYTES + 1;
  localparam int SWEEP_BITS = FLOW_BITS + 1;
  localparam int TAIL_BITS = 8 * TAIL_BYTES;

  typedef byte_t [TAIL_BYTES-1:0] tail_t;
  typedef logic [BEAT_COUNT_BITS-1:0] count_t;
  typedef logic [CARRY_BITS:0] carry_sum_t;

  localparam length_t TAIL_LENGTH = length_t'(TAIL_BYTES);
  localparam carry_sum_t TAIL_SUM = carry_sum_t'(TAIL_BYTES);
  localparam carry_t TAIL_CARRIED = carry_t'(TAIL_BYTES);

  typedef struct packed {
    logic                valid;
    logic [SEQ_BITS-1:0] expected;
    carry_t              carried;
  } control_t;

  // Final control state of a packet on its way to the RAM write
  typedef struct packed {
    logic [FLOW_BITS-1:0] flow;
    control_t                   control;
  } commit_t;

  // Base of the tail update for the beat at stage 3
  typedef enum logic [1:0] {
    BASE_ZERO,
    BASE_RUNNING,
    BASE_WRITTEN,
    BASE_RAM
  } base_e;

  function automatic carry_t carried_after(input carry_t carried, input length_t length);
    carry_sum_t sum;
    sum = {1'b0, carried} + {1'b0, length[CARRY_BITS-1:0]};
    if ((length >= TAIL_LENGTH) || (sum >= TAIL_SUM)) begin
      return TAIL_CARRIED;
    end
    return sum[CARRY_BITS-1:0];
  endfunction

  // ==========================================================================
  // Initialization sweep
  // ==========================================================================

  logic [SWEEP_BITS-1:0] sweep_q;
  logic                  sweeping;

  assign sweeping = !sweep_q[FLOW_BITS];
  assign context_ingress_init_done = !sweeping;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= '0;
    end else if (sweeping) begin
      sweep_q <= sweep_q + 1'b1;
    end
  end

  // ==========================================================================
  // Stage 1: control read
  // ==========================================================================

  logic                     control_write_enable;
  logic     [FLOW_BITS-1:0] control_write_address;
  control_t                 control_write_data;
  control_t                 control_read_data;
  logic                     tail_write_enable;
  logic     [TAIL_BITS-1:0] tail_write_data;
  logic                     tail_read_enable;
  logic     [TAIL_BITS-1:0] tail_read_data;
  logic                     commit_valid_s3;
  logic                     commit_valid_s4;
  logic                     commit_valid_s5;
  logic                     commit_unchanged_s3;
  commit_t                  commit_s3;
  commit_t                  commit_s4;
  commit_t                  commit_s5;
  tail_t                    running_q;
  tail_t                    written_q;

  dmsn_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH($bits(control_t))
  ) u_control_ram (
      .clk(clk),
      .write_enable(control_write_enable),
      .write_address(control_write_address),
      .write_data(control_write_data),
      .read_enable(ingress_context_read_s1),
      .read_address(ingress_context_flow_s1),
      .read_data(control_read_data)
  );

  logic                          valid_s2;
  logic                          first_s2;
  logic                          last_s2;
  logic                          stream_s2;
  logic    [      FLOW_BITS-1:0] flow_s2;
  logic    [       SEQ_BITS-1:0] seq_s2;
  length_t                       length_s2;
  seq_t                          tcp_length_s2;
  logic                          cut_s2;
  logic    [BEAT_COUNT_BITS-1:0] count_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= ingress_context_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_context_valid_s1) begin
      first_s2      <= ingress_context_first_s1;
      last_s2       <= ingress_context_last_s1;
      stream_s2     <= ingress_context_stream_s1;
      flow_s2       <= ingress_context_flow_s1;
      seq_s2        <= ingress_context_seq_s1;
      length_s2     <= ingress_context_length_s1;
      tcp_length_s2 <= ingress_context_tcp_length_s1;
      cut_s2        <= ingress_context_cut_s1;
      count_s2      <= ingress_context_count_s1;
    end
  end

  // ==========================================================================
  // Stage 2: resolve the context
  // ==========================================================================

  // The read at stage 1 misses the commits still at stages 3 to 5. The rate
  // match holds the input for HEADER_BEATS cycles after a last beat, so the
  // next first beat meets its predecessor's commit at stage HEADER_BEATS + 3
  // or later, and only stages 4 (large build) and 5 need forwarding. The
  // newest match wins.
  localparam int SOURCES = 3;
  localparam bit FORWARD_NEAR = (HEADER_BEATS == 1);

  control_t [SOURCES-1:0] source_control;
  logic     [SOURCES-1:0] source_match;
  logic     [SOURCES-1:0] source_in_sequence;
  carry_t   [SOURCES-1:0] source_carried_after;
  logic     [SOURCES-1:0] source_pick;
  base_e    [SOURCES-1:0] source_base;
  seq_t     [SOURCES-1:0] source_ahead;
  seq_t     [SOURCES-1:0] source_behind;

  assign source_control = {control_read_data, commit_s5.control, commit_s4.control};
  assign source_match = {
    1'b1,
    commit_valid_s5 && (commit_s5.flow == flow_s2),
    FORWARD_NEAR && commit_valid_s4 && (commit_s4.flow == flow_s2)
  };
  assign source_base = {BASE_RAM, BASE_RAM, BASE_WRITTEN};

  // Distances to every source are taken before the pick, so that the window
  // compare at stage 3 starts from a flop
  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      source_in_sequence[source]   = (source_control[source].expected == seq_s2);
      source_carried_after[source] = carried_after(source_control[source].carried, length_s2);
      source_ahead[source]         = seq_s2 - source_control[source].expected;
      source_behind[source]        = source_control[source].expected - seq_s2;
    end
  end

  always_comb begin
    source_pick = '0;
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (source_match[source]) begin
        source_pick = '0;
        source_pick[source] = 1'b1;
      end
    end
  end

  logic   found_valid;
  logic   found_continue;
  seq_t   found_expected;
  carry_t found_carried;
  carry_t found_carried_after;
  base_e  found_base;

  always_comb begin
    found_valid = 1'b0;
    found_continue = 1'b0;
    found_expected = '0;
    found_carried = '0;
    found_carried_after = '0;
    found_base = BASE_ZERO;
    for (int source = 0; source < SOURCES; source++) begin
      if (source_pick[source]) begin
        found_valid = source_control[source].valid;
        found_continue = source_control[source].valid && source_in_sequence[source];
        found_expected = source_control[source].expected;
        found_carried = source_control[source].carried;
        found_carried_after = source_carried_after[source];
        found_base = source_base[source];
      end
    end
  end

  // Packet context for this beat
  logic   open_s2;
  logic   carry_s2;
  logic   gap_s2;
  carry_t carried_s2;
  carry_t carried_after_s2;
  logic   packet_gap_q;
  carry_t packet_carried_q;
  carry_t packet_carried_after;
  carry_t start_carried_after;

  assign open_s2 = valid_s2 && first_s2 && stream_s2;
  assign carry_s2 = open_s2 && found_continue;
  assign gap_s2 = first_s2 ? (open_s2 && found_valid && !found_continue) : packet_gap_q;
  assign carried_s2 = first_s2 ? (carry_s2 ? found_carried : '0) : packet_carried_q;
  assign packet_carried_after = carried_after(packet_carried_q, length_s2);
  assign start_carried_after = carried_after('0, length_s2);
  assign carried_after_s2 = !first_s2 ? packet_carried_after
                          : carry_s2 ? found_carried_after : start_carried_after;

  always_ff @(posedge clk) begin
    if (valid_s2 && first_s2) begin
      packet_gap_q     <= gap_s2;
      packet_carried_q <= carried_s2;
    end
  end

  // Commit at the packet's last beat
  logic    commit_valid_s2;
  commit_t commit_s2;

  assign commit_valid_s2 = valid_s2 && last_s2 && stream_s2;
  assign commit_s2.flow = flow_s2;
  assign commit_s2.control.valid = !cut_s2;
  assign commit_s2.control.expected = seq_s2 + SEQ_BITS'(length_s2);
  assign commit_s2.control.carried = carried_after_s2;

  // Tail base and shift for stage 3
  base_e                base_s3;
  logic   [ SHIFTS-1:0] shift_s3;
  logic                 valid_s3;
  logic                 first_s3;
  logic                 last_s3;
  logic                 stream_s3;
  carry_t               carried_s3;
  logic                 gap_s3;
  logic                 found_valid_s3;
  logic                 found_continue_s3;
  seq_t                 found_expected_s3;
  logic   [SOURCES-1:0] source_pick_s3;
  seq_t   [SOURCES-1:0] source_ahead_s3;
  seq_t   [SOURCES-1:0] source_behind_s3;
  seq_t                 tcp_length_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      commit_valid_s3 <= 1'b0;
      commit_valid_s4 <= 1'b0;
      commit_valid_s5 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
      commit_valid_s3 <= commit_valid_s2;
      commit_valid_s4 <= commit_valid_s3 && !commit_unchanged_s3;
      commit_valid_s5 <= commit_valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      first_s3                   <= first_s2;
      last_s3                    <= last_s2;
      stream_s3                  <= stream_s2;
      carried_s3                 <= carried_s2;
      gap_s3                     <= gap_s2;
      found_valid_s3             <= found_valid;
      found_continue_s3          <= found_continue;
      found_expected_s3          <= found_expected;
      source_pick_s3             <= source_pick;
      source_ahead_s3            <= source_ahead;
      source_behind_s3           <= source_behind;
      tcp_length_s3              <= tcp_length_s2;
      context_ingress_tcp_end_s3 <= seq_s2 + tcp_length_s2;
      if (!first_s2) begin
        base_s3 <= BASE_RUNNING;
      end else if (carry_s2) begin
        base_s3 <= found_base;
      end else begin
        base_s3 <= BASE_ZERO;
      end
      for (int shift = 0; shift < SHIFTS; shift++) begin
        shift_s3[shift] <= (count_s2 == count_t'(shift));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit_valid_s2) begin
      commit_s3 <= commit_s2;
    end
    if (commit_valid_s3) begin
      commit_s4 <= commit_s3;
    end
    if (commit_valid_s4) begin
      commit_s5 <= commit_s4;
    end
  end

  // Tail read lands at stage 3, after the commit at stage 4 has written
  assign tail_read_enable = open_s2;

  dmsn_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH($bits(tail_t))
  ) u_tail_ram (
      .clk          (clk),
      .write_enable (tail_write_enable),
      .write_address(commit_s4.flow),
      .write_data   (tail_write_data),
      .read_enable  (tail_read_enable),
      .read_address (flow_s2),
      .read_data    (tail_read_data)
  );

  // ==========================================================================
  // Stage 3: class
  // ==========================================================================

  logic [SOURCES-1:0] source_ahead_window;
  logic [SOURCES-1:0] source_ahead_any;
  logic [SOURCES-1:0] source_behind_window;

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      source_ahead_window[source] = (source_ahead_s3[source] != '0)
                                  && (source_ahead_s3[source] <= ingress_context_hold_window);
      source_ahead_any[source] = (source_ahead_s3[source] != '0)
                               && !source_ahead_s3[source][SEQ_BITS-1];
      source_behind_window[source] = (source_behind_s3[source] != '0)
                                   && (source_behind_s3[source] <= ingress_context_hold_window);
    end
  end

  logic classed_s3;
  logic zero_s3;
  logic ahead_window_s3;
  logic ahead_any_s3;
  logic behind_window_s3;
  seq_t behind_s3;

  assign classed_s3 = ingress_context_reassembly_s3 && valid_s3 && first_s3 && stream_s3
                    && found_valid_s3;
  assign zero_s3 = first_s3 && last_s3 && (tcp_length_s3 == '0);
  assign ahead_window_s3 = |(source_pick_s3 & source_ahead_window);
  assign ahead_any_s3 = |(source_pick_s3 & source_ahead_any);
  assign behind_window_s3 = |(source_pick_s3 & source_behind_window);

  always_comb begin
    behind_s3 = '0;
    for (int source = 0; source < SOURCES; source++) begin
      behind_s3 |= {SEQ_BITS{source_pick_s3[source]}} & source_behind_s3[source];
    end
  end

  assign context_ingress_zero_s3 = zero_s3;
  assign context_ingress_ahead_s3 = classed_s3 && ahead_window_s3 && !zero_s3;
  assign context_ingress_ahead_any_s3 = classed_s3 && ahead_any_s3 && !zero_s3;

  // Class held over to the packet's last beat
  logic packet_behind_q;
  seq_t packet_behind_distance_q;
  logic packet_found_valid_q;
  seq_t packet_found_expected_q;

  always_ff @(posedge clk) begin
    if (valid_s3 && first_s3) begin
      packet_behind_q          <= classed_s3 && behind_window_s3;
      packet_behind_distance_q <= behind_s3;
      packet_found_valid_q     <= found_valid_s3;
      packet_found_expected_q  <= found_expected_s3;
    end
  end

  // Rows that leave the context unchanged write nothing, so the forwarding
  // sources never carry them
  logic behind_packet;
  seq_t behind_distance;
  logic behind_unchanged;
  logic zero_unchanged;
  logic before_valid;
  seq_t before_expected;

  assign behind_packet = first_s3 ? (classed_s3 && behind_window_s3) : packet_behind_q;
  assign behind_distance = first_s3 ? behind_s3 : packet_behind_distance_q;
  assign behind_unchanged = behind_packet && (tcp_length_s3 <= behind_distance);
  assign zero_unchanged = classed_s3 && zero_s3 && !found_continue_s3;
  assign commit_unchanged_s3 = ingress_context_divert_s3 || behind_unchanged || zero_unchanged;
  assign before_valid = first_s3 ? found_valid_s3 : packet_found_valid_q;
  assign before_expected = first_s3 ? found_expected_s3 : packet_found_expected_q;

  // Context after the packet, for the release compare at stage 4
  always_ff @(posedge clk) begin
    if (valid_s3 && last_s3) begin
      context_ingress_after_valid_s4 <= commit_unchanged_s3 ? before_valid
                                                            : commit_s3.control.valid;
      context_ingress_after_seq_s4 <= commit_unchanged_s3 ? before_expected
                                                          : commit_s3.control.expected;
    end
  end

  assign context_ingress_gap_event = valid_s3 && first_s3 && gap_s3 && !ingress_context_divert_s3;

  // ==========================================================================
  // Stage 3: tail update
  // ==========================================================================

  tail_t base;
  tail_t shifted;

  always_comb begin
    unique case (base_s3)
      BASE_RUNNING: base = running_q;
      BASE_WRITTEN: base = written_q;
      BASE_RAM:     base = tail_t'(tail_read_data);
      BASE_ZERO:    base = '0;
    endcase
  end

  // Entry TAIL_BYTES - 1 is the newest byte
  always_comb begin
    for (int index = 0; index < TAIL_BYTES; index++) begin
      shifted[index] = '0;
      for (int shift = 0; shift < SHIFTS; shift++) begin
        if (index >= TAIL_BYTES - shift) begin
          shifted[index] |= {8{shift_s3[shift]}}
                          & ingress_context_data_s3[index-(TAIL_BYTES-shift)];
        end else begin
          shifted[index] |= {8{shift_s3[shift]}} & base[index+shift];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3 && stream_s3) begin
      running_q <= shifted;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      context_ingress_carried_s4 <= carried_s3;
      context_ingress_gap_s4     <= gap_s3;
    end
    if (valid_s3 && first_s3) begin
      context_ingress_tail_s4 <= base;
    end
  end

  // ==========================================================================
  // Stage 4: write back
  // ==========================================================================

  assign control_write_enable = commit_valid_s4 || sweeping;
  assign control_write_address = sweeping ? sweep_q[FLOW_BITS-1:0] : commit_s4.flow;
  assign control_write_data = sweeping ? '0 : commit_s4.control;
  assign tail_write_enable = commit_valid_s4;
  assign tail_write_data = TAIL_BITS'(running_q);

  always_ff @(posedge clk) begin
    if (commit_valid_s4) begin
      written_q <= running_q;
    end
  end

endmodule
