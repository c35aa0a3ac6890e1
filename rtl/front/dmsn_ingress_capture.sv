// ============================================================================
// dmsn_ingress_capture.sv : stage 1 beat capture, byte count and faults
// ============================================================================

module dmsn_ingress_capture
  import dmsn_pkg::*;
  import dmsn_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input filter_map_t command_ingress_map,
    input gen_t        command_ingress_generation,
    input logic        regs_ingress_first_match,

    // Beat accepted at stage 0
    input logic                            s_axis_tvalid,
    input logic                            s_axis_tready,
    input logic                            accept,
    input logic                            accept_first,
    input logic                            in_packet_q,
    input filter_map_t                     packet_map_q,
    input logic                            from_release,
    input logic           [ BEAT_BITS-1:0] in_data,
    input logic           [BEAT_BYTES-1:0] in_keep,
    input logic                            in_last,
    input tuser_in_t                       in_user,
    input logic                            in_cut,
    input logic                            has_bytes,
    input logic           [BEATS_BITS-1:0] beats_before,
    input logic                            cut_before,
    input logic                            cut_event,
    input logic                            takes,
    input logic                            opens_line,
    input logic           [           1:0] lines_used,
    input packet_police_t                  police_accept,

    // Beat at stage 1
    output logic                              valid_s1,
    output stage_beat_t                       beat_s1,
    output logic                              stall_s1,
    output logic                              context_read_s1,
    output logic                              cut_event_s1,
    output logic        [  TUSER_IN_BITS-1:0] packet_user_q,
    output logic        [BEAT_COUNT_BITS-1:0] count_s1,
    output length_t                           length_s1,
    output seq_t                              tcp_length_s1,
    output logic                              stream_s1,
    output logic                              fault_s1,
    output logic                              port_s1,
    output logic                              lookup_s1,

    // Hole lookup
    output logic                 ingress_reassembly_lookup_valid,
    output logic [FLOW_BITS-1:0] ingress_reassembly_lookup_flow
);

  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int USER_FIELD_BITS = TUSER_IN_BITS - 1;

  typedef logic [BEAT_COUNT_BITS-1:0] count_t;
  typedef logic [FLOW_FIELD_BITS-1:0] flow_field_t;

  localparam flow_field_t FLOW_LIMIT = flow_field_t'(FLOWS);

  logic [BEAT_BYTES-1:0] keep_s1;
  logic                  takes_s1;
  logic                  has_bytes_s1;
  logic                  tracked_s1;
  logic                  range_fault_s1;
  logic                  packet_stream_q;
  seq_t                  tcp_running_q;
  logic                  flow_in_range;

  // Flow range checked at acceptance so that the context read starts from a flop
  assign flow_in_range = (in_user.flow < FLOW_LIMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1        <= 1'b0;
      stall_s1        <= 1'b0;
      context_read_s1 <= 1'b0;
    end else begin
      valid_s1        <= accept;
      stall_s1        <= s_axis_tvalid && !s_axis_tready;
      context_read_s1 <= accept_first && in_user.stream && flow_in_range;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      beat_s1.first            <= !in_packet_q;
      beat_s1.last             <= in_last;
      beat_s1.released         <= from_release;
      beat_s1.data             <= beat_data_t'(in_data);
      beat_s1.offset           <= pos_t'(beats_before) << BEAT_SHIFT;
      beat_s1.count            <= '0;
      beat_s1.length           <= '0;
      beat_s1.cut              <= cut_before || cut_event || in_cut;
      beat_s1.opens_line       <= opens_line;
      beat_s1.lines_used       <= lines_used;
      beat_s1.map              <= in_packet_q ? packet_map_q : command_ingress_map;
      beat_s1.beat_index       <= beats_before[BEAT_INDEX_BITS-1:0];
      beat_s1.generation       <= command_ingress_generation;
      beat_s1.first_match_mode <= regs_ingress_first_match;
      beat_s1.police           <= police_accept;
      beat_s1.user             <= in_user;
      keep_s1                  <= in_keep;
      takes_s1                 <= takes;
      has_bytes_s1             <= has_bytes;
      cut_event_s1             <= cut_event;
      tracked_s1               <= in_user.stream && flow_in_range;
      range_fault_s1           <= in_user.stream && !flow_in_range;
    end
  end

  // Bytes from bit 0 up to the first clear keep bit
  logic [BEAT_COUNT_BITS-1:0] keep_run;
  logic                       keep_hole;
  logic [BEAT_COUNT_BITS-1:0] tcp_count_s1;
  logic                       user_changed;

  always_comb begin
    keep_run = BEAT_COUNT_BITS'(BEAT_BYTES);
    for (int index = BEAT_BYTES - 1; index >= 0; index--) begin
      if (!keep_s1[index]) begin
        keep_run = count_t'(index);
      end
    end
  end

  assign keep_hole = ((keep_s1 + 1'b1) & keep_s1) != '0;
  assign count_s1 = !takes_s1 ? '0 : beat_s1.last ? keep_run : BEAT_COUNT_BITS'(BEAT_BYTES);
  assign length_s1 = length_t'(beat_s1.offset) + length_t'(count_s1);

  // The TCP length counts the bytes after an oversize cut as well
  assign tcp_count_s1 = !has_bytes_s1 ? '0 : beat_s1.last ? keep_run : BEAT_COUNT_BITS'(BEAT_BYTES);
  assign tcp_length_s1 = (beat_s1.first ? '0 : tcp_running_q) + SEQ_BITS'(tcp_count_s1);

  assign port_s1 = valid_s1 && !beat_s1.released;
  assign stream_s1 = beat_s1.first ? tracked_s1 : packet_stream_q;
  assign user_changed = !beat_s1.first
                      && (beat_s1.user[USER_FIELD_BITS-1:0] != packet_user_q[USER_FIELD_BITS-1:0]);
  assign fault_s1 = !beat_s1.released
                  && ((beat_s1.last ? keep_hole : !(&keep_s1)) || user_changed
                      || (beat_s1.user.eos != beat_s1.last)
                      || (beat_s1.first && range_fault_s1));

  always_ff @(posedge clk) begin
    if (valid_s1 && beat_s1.first) begin
      packet_user_q   <= beat_s1.user;
      packet_stream_q <= tracked_s1;
    end
    if (valid_s1) begin
      tcp_running_q <= tcp_length_s1;
    end
  end

  // A port segment of a tracked flow looks up its hole entry
  assign lookup_s1 = port_s1 && beat_s1.first && tracked_s1;
  assign ingress_reassembly_lookup_valid = lookup_s1;
  assign ingress_reassembly_lookup_flow = beat_s1.user.flow[FLOW_BITS-1:0];

endmodule
