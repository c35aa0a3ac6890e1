// ============================================================================
// dmsn_ingress_output.sv : stage 4 window, history and release outputs
// ============================================================================

module dmsn_ingress_output
  import dmsn_pkg::*;
  import dmsn_ingress_pkg::*;
(
    // Beat at stage 4
    input logic          valid_s4,
    input stage_beat_t   beat_s4,
    input logic          divert_s4,
    input logic          fresh_s4,
    input police_level_t refill_s4,
    input tag_t          tag_s4,
    input line_t         tail_line_s4,
    input line_t         line_s4,
    input logic          holding_s4,
    input hole_t         entry_s4,
    input seq_t          start_s4,

    // Flow context at stage 4
    input carry_t                  carried_s4,
    input logic                    gap_s4,
    input byte_t  [TAIL_BYTES-1:0] tail_s4,
    input logic                    after_valid_s4,
    input seq_t                    after_seq_s4,

    // Front pipeline
    output logic          ingress_window_valid,
    output ingress_beat_t ingress_window_beat,

    // History buffer
    output logic           ingress_history_tail_valid,
    output line_t          ingress_history_tail_line,
    output line_data_t     ingress_history_tail_data,
    output logic           ingress_history_write_valid,
    output history_write_t ingress_history_write,
    output logic           ingress_history_start_valid,
    output tag_t           ingress_history_start_tag,
    output packet_info_t   ingress_history_start_info,
    output logic           ingress_history_end_valid,
    output tag_t           ingress_history_end_tag,
    output packet_end_t    ingress_history_end_info,

    // Release request
    output logic             ingress_reassembly_release_valid,
    output release_request_t ingress_reassembly_release
);

  logic scanned_s4;

  assign scanned_s4 = valid_s4 && !divert_s4;

  // Line reservations end at stage 3
  wire lines_unused;
  assign lines_unused = ^{beat_s4.opens_line, beat_s4.lines_used};

  // The rate ends in the refill at stage 2
  wire rate_unused;
  assign rate_unused = ^beat_s4.police.rate;

  assign ingress_window_valid = scanned_s4;
  assign ingress_window_beat.meta.tag = tag_s4;
  assign ingress_window_beat.meta.offset = beat_s4.offset;
  assign ingress_window_beat.meta.count = beat_s4.count;
  assign ingress_window_beat.meta.first = beat_s4.first;
  assign ingress_window_beat.meta.last = beat_s4.last;
  assign ingress_window_beat.meta.carried = carried_s4;
  assign ingress_window_beat.meta.map = beat_s4.map;
  assign ingress_window_beat.meta.police.mode = beat_s4.police.mode;
  assign ingress_window_beat.meta.police.group = beat_s4.police.group;
  assign ingress_window_beat.meta.police.fresh = fresh_s4;
  assign ingress_window_beat.meta.police.burst = beat_s4.police.burst;
  assign ingress_window_beat.meta.police.refill = refill_s4;
  assign ingress_window_beat.data = beat_s4.data;
  assign ingress_window_beat.carry = tail_s4[TAIL_BYTES-1-:HISTORY_BYTES];

  // Tail line holds the carried bytes right-aligned, byte 0 unused
  assign ingress_history_tail_valid = scanned_s4 && beat_s4.first;
  assign ingress_history_tail_line = tail_line_s4;
  assign ingress_history_tail_data = line_data_t'({tail_s4, 8'h00});

  assign ingress_history_write_valid = scanned_s4 && (beat_s4.count != '0);
  assign ingress_history_write.line = line_s4;
  assign ingress_history_write.beat = beat_s4.beat_index;
  assign ingress_history_write.data = beat_s4.data;

  assign ingress_history_start_valid = scanned_s4 && beat_s4.first;
  assign ingress_history_start_tag = tag_s4;
  assign ingress_history_start_info.generation = beat_s4.generation;
  assign ingress_history_start_info.group_mask = beat_s4.user.group_mask;
  assign ingress_history_start_info.carried = carried_s4;
  assign ingress_history_start_info.first_match_mode = beat_s4.first_match_mode;
  assign ingress_history_start_info.gap = gap_s4;
  assign ingress_history_start_info.held = beat_s4.released;
  assign ingress_history_start_info.first_line = tail_line_s4;
  assign ingress_history_start_info.user = beat_s4.user;

  assign ingress_history_end_valid = scanned_s4 && beat_s4.last;
  assign ingress_history_end_tag = tag_s4;
  assign ingress_history_end_info.length = beat_s4.length;
  assign ingress_history_end_info.oversize = beat_s4.cut;

  // Release compare of the context after the packet with the held start
  seq_t after_distance;
  logic release_fill;
  logic release_flush;

  assign after_distance = after_seq_s4 - start_s4;
  assign release_fill = after_valid_s4 && (after_seq_s4 == start_s4);
  assign release_flush = !after_valid_s4 || ((after_distance != '0) && !after_distance[SEQ_BITS-1]);

  assign ingress_reassembly_release_valid = scanned_s4 && beat_s4.last && !beat_s4.released
                                          && holding_s4 && (release_fill || release_flush);
  assign ingress_reassembly_release.fill = release_fill;
  assign ingress_reassembly_release.entry = entry_s4;
endmodule
