// ============================================================================
// dmsn_reassembly.sv : TCP reassembly buffer of held segments
// ============================================================================

module dmsn_reassembly
  import dmsn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input config_t regs_config,

    // Hole lookup at ingress stage 1, answered at stage 3
    input  logic                       ingress_reassembly_lookup_valid,
    input  logic       [FLOW_BITS-1:0] ingress_reassembly_lookup_flow,
    output logic                       reassembly_ingress_holding_s2,
    output logic                       reassembly_ingress_found,
    output hole_t                      reassembly_ingress_entry,
    output hole_view_t                 reassembly_ingress_hole,
    output logic                       reassembly_ingress_room_new,
    output logic                       reassembly_ingress_room_append,

    // Held segments from ingress stage 3
    input logic          ingress_reassembly_hold_valid,
    input hold_request_t ingress_reassembly_hold,
    input logic          ingress_reassembly_write_valid,
    input held_beat_t    ingress_reassembly_write,

    // Releases
    input  logic             ingress_reassembly_release_valid,
    input  release_request_t ingress_reassembly_release,
    input  logic             ingress_reassembly_quiet,
    output logic             reassembly_ingress_release_pending,
    output logic             reassembly_ingress_release_valid,
    output release_beat_t    reassembly_ingress_release_beat,
    input  logic             ingress_reassembly_release_ready,

    output reassembly_status_t reassembly_regs_status
);

  localparam int BUFFER_WORDS = HELD_LINES * BEATS_PER_LINE;
  localparam int BUFFER_ADDRESS_BITS = HELD_LINE_BITS + BEAT_INDEX_BITS;
  localparam int SEGMENT_LINE_BITS = $clog2(LARGEST_LINES + 1);
  // One bit over HOLD_LIMIT, so the scan sees an age past any limit before it wraps
  localparam int STAMP_BITS = $bits(regs_config.hold_limit) + 1;

  typedef logic [HELD_LINE_BITS:0] line_count_t;
  typedef logic [DESCRIPTOR_BITS:0] descriptor_count_t;
  typedef logic [HOLE_BITS:0] entry_count_t;
  typedef logic [BUFFER_ADDRESS_BITS-1:0] buffer_address_t;
  typedef logic [SEGMENT_LINE_BITS-1:0] segment_lines_t;
  typedef logic [BEAT_INDEX_BITS-1:0] beat_index_t;
  typedef logic [STAMP_BITS-1:0] stamp_t;

  localparam line_count_t LARGEST_LINE_COUNT = line_count_t'(LARGEST_LINES);
  localparam line_count_t ADMIT_LINES = line_count_t'(HOLD_ADMIT_LINES);
  localparam descriptor_count_t ADMIT_DESCRIPTORS_IN_USE =
      descriptor_count_t'(HELD_DESCRIPTORS - HOLD_ADMIT_DESCRIPTORS);

  if (BEATS_PER_LINE < 2 || (1 << BEAT_INDEX_BITS) != BEATS_PER_LINE) begin : g_line_check
    $error("a held line must hold a power of two beats, at least two");
  end
  if (LARGEST_LINES * LINE_BYTES != LARGEST_PACKET) begin : g_largest_check
    $error("the largest packet must be a whole number of lines");
  end

  typedef struct packed {
    tuser_in_t  user;
    length_t    length;
    logic       cut;
    held_line_t first_line;
  } descriptor_t;

  // ==========================================================================
  // Hole table
  // ==========================================================================

  logic             [HOLE_ENTRIES-1:0] entry_valid_q;
  logic             [HOLE_ENTRIES-1:0] entry_releasing_q;
  logic             [HOLE_ENTRIES-1:0] entry_flush_q;
  logic             [   FLOW_BITS-1:0] entry_flow_q      [HOLE_ENTRIES];
  seq_t                                entry_start_q     [HOLE_ENTRIES];
  seq_t                                entry_end_q       [HOLE_ENTRIES];
  held_descriptor_t                    entry_first_q     [HOLE_ENTRIES];
  held_descriptor_t                    entry_last_q      [HOLE_ENTRIES];
  stamp_t                              entry_stamp_q     [HOLE_ENTRIES];

  logic                                entry_free;
  hole_t                               free_entry;
  logic                                releasing_any;
  hole_t                               releasing_entry;
  stamp_t                              cycle_q;

  // Lowest free entry and lowest releasing entry
  always_comb begin
    entry_free = 1'b0;
    free_entry = '0;
    releasing_any = 1'b0;
    releasing_entry = '0;
    for (int index = HOLE_ENTRIES - 1; index >= 0; index--) begin
      if (!entry_valid_q[index]) begin
        entry_free = 1'b1;
        free_entry = hole_t'(index);
      end
      if (entry_valid_q[index] && entry_releasing_q[index]) begin
        releasing_any   = 1'b1;
        releasing_entry = hole_t'(index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // ==========================================================================
  // Flow lookup
  // ==========================================================================

  logic  found_s2;
  hole_t entry_s2;
  logic  found_s3;
  hole_t entry_s3;
  logic  match_any;
  hole_t match_entry;

  // At most one entry holds a flow, so the matches are ORed into an index
  always_comb begin
    match_any   = 1'b0;
    match_entry = '0;
    for (int index = 0; index < HOLE_ENTRIES; index++) begin
      if (entry_valid_q[index] && (entry_flow_q[index] == ingress_reassembly_lookup_flow)) begin
        match_any   = 1'b1;
        match_entry = match_entry | hole_t'(index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_s2 <= 1'b0;
      found_s3 <= 1'b0;
    end else begin
      found_s2 <= ingress_reassembly_lookup_valid && match_any;
      found_s3 <= found_s2;
    end
  end

  always_ff @(posedge clk) begin
    entry_s2 <= match_entry;
    entry_s3 <= entry_s2;
  end

  assign reassembly_ingress_holding_s2 = found_s2 && entry_valid_q[entry_s2]
                                       && !entry_releasing_q[entry_s2];
  assign reassembly_ingress_found = found_s3 && entry_valid_q[entry_s3];
  assign reassembly_ingress_entry = entry_s3;
  assign reassembly_ingress_hole.releasing = entry_releasing_q[entry_s3];
  assign reassembly_ingress_hole.start = entry_start_q[entry_s3];
  assign reassembly_ingress_hole.tcp_end = entry_end_q[entry_s3];

  // ==========================================================================
  // Hold requests
  // ==========================================================================

  hold_request_t    hold;
  logic             hold_valid;
  logic             hold_create;
  logic             hold_append;
  hole_t            hold_entry;
  logic             descriptor_available;
  held_descriptor_t descriptor_index;
  logic             descriptor_give;
  held_descriptor_t descriptor_give_index;

  assign hold = ingress_reassembly_hold;
  assign hold_valid = ingress_reassembly_hold_valid;
  assign hold_create = hold_valid && (hold.op == HOLE_HOLD) && !hold.found;
  assign hold_append = hold_valid && !hold_create;
  assign hold_entry = hold_create ? free_entry : hold.entry;

  dmsn_reassembly_free_list #(
      .COUNT(HELD_DESCRIPTORS)
  ) u_free_descriptors (
      .clk       (clk),
      .rst_n     (rst_n),
      .available (descriptor_available),
      .index     (descriptor_index),
      .take      (hold_valid),
      .give_valid(descriptor_give),
      .give_index(descriptor_give_index)
  );

  // ==========================================================================
  // Held beat writes
  // ==========================================================================

  held_beat_t       write;
  logic             write_valid;
  logic             segment_open_q;
  held_descriptor_t segment_descriptor_q;
  hole_t            segment_entry_q;
  logic             segment_hold_q;
  tuser_in_t        segment_user_q;
  segment_lines_t   segment_lines_q;
  beat_index_t      segment_beat_q;
  held_line_t       segment_line_q;
  held_line_t       segment_first_line_q;

  held_descriptor_t current_descriptor;
  hole_t            current_entry;
  logic             current_hold;
  tuser_in_t        current_user;
  segment_lines_t   current_lines;
  beat_index_t      current_beat;
  logic             stores;
  logic             opens_line;
  logic             line_available;
  held_line_t       free_line;
  held_line_t       beat_line;
  held_line_t       first_line;
  segment_lines_t   lines_total;
  logic             write_last;
  logic             end_update;

  assign write = ingress_reassembly_write;
  assign write_valid = ingress_reassembly_write_valid;

  // The first beat comes with its hold request
  assign current_descriptor = hold_valid ? descriptor_index : segment_descriptor_q;
  assign current_entry = hold_valid ? hold_entry : segment_entry_q;
  assign current_hold = hold_valid ? (hold.op == HOLE_HOLD) : segment_hold_q;
  assign current_user = hold_valid ? hold.user : segment_user_q;
  assign current_lines = hold_valid ? '0 : segment_lines_q;
  assign current_beat = hold_valid ? '0 : segment_beat_q;

  // Bytes are packed, so a line opens at every line-sized step of the count
  assign stores = write_valid && (write.count != '0);
  assign opens_line = stores && (current_beat == '0);
  assign beat_line = opens_line ? free_line : segment_line_q;
  assign first_line = (current_lines == '0) ? beat_line : segment_first_line_q;
  assign lines_total = current_lines + segment_lines_t'(opens_line);
  assign write_last = write_valid && write.last;
  assign end_update = write_last && current_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_open_q <= 1'b0;
    end else if (write_valid) begin
      segment_open_q <= !write.last;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_valid) begin
      segment_descriptor_q <= descriptor_index;
      segment_entry_q      <= hold_entry;
      segment_hold_q       <= (hold.op == HOLE_HOLD);
      segment_user_q       <= hold.user;
    end
    if (write_valid) begin
      segment_lines_q <= lines_total;
      segment_beat_q  <= current_beat + beat_index_t'(stores);
    end
    if (opens_line) begin
      segment_line_q <= beat_line;
    end
    if (opens_line && (current_lines == '0)) begin
      segment_first_line_q <= beat_line;
    end
  end

  // ==========================================================================
  // Storage writes
  // ==========================================================================

  // RAM writes are registered once, and the reader waits for them
  logic                             buffer_write_q;
  buffer_address_t                  buffer_write_address_q;
  logic             [BEAT_BITS-1:0] buffer_write_data_q;
  logic                             link_write_q;
  held_line_t                       link_write_address_q;
  held_line_t                       link_write_data_q;
  logic                             descriptor_write_q;
  held_descriptor_t                 descriptor_write_address_q;
  descriptor_t                      descriptor_write_data_q;
  logic                             chain_write_q;
  held_descriptor_t                 chain_write_address_q;
  held_descriptor_t                 chain_write_data_q;
  logic                             write_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_write_q     <= 1'b0;
      link_write_q       <= 1'b0;
      descriptor_write_q <= 1'b0;
      chain_write_q      <= 1'b0;
    end else begin
      buffer_write_q     <= stores;
      link_write_q       <= opens_line && (current_lines != '0);
      descriptor_write_q <= write_last;
      chain_write_q      <= hold_append;
    end
  end

  always_ff @(posedge clk) begin
    if (stores) begin
      buffer_write_address_q <= {beat_line, current_beat};
      buffer_write_data_q    <= BEAT_BITS'(write.data);
    end
    if (opens_line) begin
      link_write_address_q <= segment_line_q;
      link_write_data_q    <= beat_line;
    end
    if (write_last) begin
      descriptor_write_address_q         <= current_descriptor;
      descriptor_write_data_q.user       <= current_user;
      descriptor_write_data_q.length     <= write.length;
      descriptor_write_data_q.cut        <= write.cut;
      descriptor_write_data_q.first_line <= first_line;
    end
    if (hold_append) begin
      chain_write_address_q <= entry_last_q[hold.entry];
      chain_write_data_q    <= descriptor_index;
    end
  end

  assign write_pending = segment_open_q || buffer_write_q || link_write_q || descriptor_write_q
                       || chain_write_q;

  // ==========================================================================
  // Age scan
  // ==========================================================================

  // Read, subtract and compare each take a stage. An entry is freed only
  // after its whole list has been read out, which takes longer than these
  // stages, so checking the entry again when the flush is applied is enough.
  hole_t  scan_entry_q;
  logic   age_valid_q;
  hole_t  age_entry_q;
  stamp_t age_stamp_q;
  logic   compare_valid_q;
  hole_t  compare_entry_q;
  stamp_t compare_age_q;
  logic   expired_q;
  hole_t  expired_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_entry_q    <= '0;
      age_valid_q     <= 1'b0;
      compare_valid_q <= 1'b0;
      expired_q       <= 1'b0;
    end else begin
      scan_entry_q <= (scan_entry_q == hole_t'(HOLE_ENTRIES - 1)) ? '0 : scan_entry_q + 1'b1;
      age_valid_q <= entry_valid_q[scan_entry_q] && !entry_releasing_q[scan_entry_q];
      compare_valid_q <= age_valid_q;
      expired_q <= compare_valid_q && (compare_age_q > stamp_t'(regs_config.hold_limit));
    end
  end

  always_ff @(posedge clk) begin
    age_entry_q     <= scan_entry_q;
    age_stamp_q     <= entry_stamp_q[scan_entry_q];
    compare_entry_q <= age_entry_q;
    compare_age_q   <= cycle_q - age_stamp_q;
    expired_entry_q <= compare_entry_q;
  end

  // ==========================================================================
  // Entry updates
  // ==========================================================================

  logic             reader_busy_q;
  hole_t            reader_entry_q;
  logic             reader_start_q;
  logic             reader_done;
  logic             pick;
  release_request_t release_request;

  assign release_request = ingress_reassembly_release;

  logic [HOLE_ENTRIES-1:0] release_starts;
  logic [HOLE_ENTRIES-1:0] release_flushes;

  // A segment is classed with the enable of the cycle that accepted it, so
  // its hold can arrive three cycles after reassembly is turned off. The
  // flush-all lasts those three cycles, also when the enable returns sooner.
  localparam int LATE_HOLD_CYCLES = 3;

  logic [LATE_HOLD_CYCLES-1:0] off_history_q;
  logic                        flush_all;

  assign flush_all = !regs_config.reassembly_enable || (off_history_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_history_q <= '0;
    end else begin
      off_history_q <= {off_history_q[LATE_HOLD_CYCLES-2:0], !regs_config.reassembly_enable};
    end
  end

  // A release request names its kind and wins over the age scan and the
  // flush-all in the same cycle. Every other start of a release is a flush.
  always_comb begin
    for (int index = 0; index < HOLE_ENTRIES; index++) begin
      release_flushes[index] = 1'b1;
      release_starts[index] = flush_all
                            || (expired_q && (expired_entry_q == hole_t'(index)))
                            || (hold_valid && (hold.op == HOLE_REFUSE_JOIN)
                                && (hold.entry == hole_t'(index)));
      if (ingress_reassembly_release_valid && (release_request.entry == hole_t'(index))) begin
        release_flushes[index] = !release_request.fill;
        release_starts[index]  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q     <= '0;
      entry_releasing_q <= '0;
      entry_flush_q     <= '0;
    end else begin
      for (int index = 0; index < HOLE_ENTRIES; index++) begin
        if (hold_create && (free_entry == hole_t'(index))) begin
          entry_valid_q[index]     <= 1'b1;
          entry_releasing_q[index] <= 1'b0;
          entry_flush_q[index]     <= 1'b0;
        end else if (reader_done && (reader_entry_q == hole_t'(index))) begin
          entry_valid_q[index]     <= 1'b0;
          entry_releasing_q[index] <= 1'b0;
        end else if (entry_valid_q[index] && !entry_releasing_q[index] && release_starts[index])
        begin
          entry_releasing_q[index] <= 1'b1;
          entry_flush_q[index]     <= release_flushes[index];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < HOLE_ENTRIES; index++) begin
      if (hold_create && (free_entry == hole_t'(index))) begin
        entry_flow_q[index]  <= hold.user.flow[FLOW_BITS-1:0];
        entry_start_q[index] <= hold.user.seq;
        entry_end_q[index]   <= hold.user.seq;
        entry_stamp_q[index] <= cycle_q;
        entry_first_q[index] <= descriptor_index;
        entry_last_q[index]  <= descriptor_index;
      end else if (hold_append && (hold.entry == hole_t'(index))) begin
        entry_last_q[index] <= descriptor_index;
      end
      if (end_update && (current_entry == hole_t'(index))) begin
        entry_end_q[index] <= write.tcp_end;
      end
    end
  end

  // ==========================================================================
  // Release reader
  // ==========================================================================

  logic                             descriptor_read_enable;
  held_descriptor_t                 descriptor_read_address;
  descriptor_t                      descriptor_read_data;
  held_descriptor_t                 chain_read_data;
  logic                             buffer_read_enable;
  buffer_address_t                  buffer_read_address;
  logic             [BEAT_BITS-1:0] buffer_read_data;
  logic                             link_read_enable;
  held_line_t                       link_read_address;
  held_line_t                       link_read_data;
  logic                             line_give;
  held_line_t                       line_give_index;

  // A list is started only when nothing can still join it
  assign pick = !reader_busy_q && releasing_any && ingress_reassembly_quiet && !write_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_busy_q  <= 1'b0;
      reader_start_q <= 1'b0;
    end else begin
      reader_start_q <= pick;
      if (pick) begin
        reader_busy_q <= 1'b1;
      end else if (reader_done) begin
        reader_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      reader_entry_q <= releasing_entry;
    end
  end

  dmsn_reassembly_reader u_reader (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .start_valid            (reader_start_q),
      .start_first            (entry_first_q[reader_entry_q]),
      .start_last             (entry_last_q[reader_entry_q]),
      .start_fill             (!entry_flush_q[reader_entry_q]),
      .descriptor_read_enable (descriptor_read_enable),
      .descriptor_read_address(descriptor_read_address),
      .descriptor_user        (descriptor_read_data.user),
      .descriptor_length      (descriptor_read_data.length),
      .descriptor_cut         (descriptor_read_data.cut),
      .descriptor_first_line  (descriptor_read_data.first_line),
      .descriptor_next        (chain_read_data),
      .buffer_read_enable     (buffer_read_enable),
      .buffer_read_address    (buffer_read_address),
      .buffer_read_data       (beat_data_t'(buffer_read_data)),
      .link_read_enable       (link_read_enable),
      .link_read_address      (link_read_address),
      .link_read_data         (link_read_data),
      .line_free_valid        (line_give),
      .line_free_index        (line_give_index),
      .descriptor_free_valid  (descriptor_give),
      .descriptor_free_index  (descriptor_give_index),
      .release_valid          (reassembly_ingress_release_valid),
      .release_beat           (reassembly_ingress_release_beat),
      .release_ready          (ingress_reassembly_release_ready),
      .release_done           (reader_done)
  );

  assign reassembly_ingress_release_pending = releasing_any || reader_busy_q;

  // ==========================================================================
  // Storage
  // ==========================================================================

  dmsn_ram_1r1w #(
      .DEPTH(BUFFER_WORDS),
      .WIDTH(BEAT_BITS)
  ) u_line_buffer (
      .clk          (clk),
      .write_enable (buffer_write_q),
      .write_address(buffer_write_address_q),
      .write_data   (buffer_write_data_q),
      .read_enable  (buffer_read_enable),
      .read_address (buffer_read_address),
      .read_data    (buffer_read_data)
  );

  dmsn_ram_1r1w #(
      .DEPTH(HELD_LINES),
      .WIDTH(HELD_LINE_BITS)
  ) u_line_links (
      .clk          (clk),
      .write_enable (link_write_q),
      .write_address(link_write_address_q),
      .write_data   (link_write_data_q),
      .read_enable  (link_read_enable),
      .read_address (link_read_address),
      .read_data    (link_read_data)
  );

  dmsn_ram_1r1w #(
      .DEPTH(HELD_DESCRIPTORS),
      .WIDTH($bits(descriptor_t))
  ) u_descriptors (
      .clk          (clk),
      .write_enable (descriptor_write_q),
      .write_address(descriptor_write_address_q),
      .write_data   (descriptor_write_data_q),
      .read_enable  (descriptor_read_enable),
      .read_address (descriptor_read_address),
      .read_data    (descriptor_read_data)
  );

  dmsn_ram_1r1w #(
      .DEPTH(HELD_DESCRIPTORS),
      .WIDTH(DESCRIPTOR_BITS)
  ) u_descriptor_links (
      .clk          (clk),
      .write_enable (chain_write_q),
      .write_address(chain_write_address_q),
      .write_data   (chain_write_data_q),
      .read_enable  (descriptor_read_enable),
      .read_address (descriptor_read_address),
      .read_data    (chain_read_data)
  );

  dmsn_reassembly_free_list #(
      .COUNT(HELD_LINES)
  ) u_free_lines (
      .clk       (clk),
      .rst_n     (rst_n),
      .available (line_available),
      .index     (free_line),
      .take      (opens_line),
      .give_valid(line_give),
      .give_index(line_give_index)
  );

  // ==========================================================================
  // Admission and status
  // ==========================================================================

  // Every hold, join and refuse-join reserves a largest packet of lines. Its
  // lines move from the reservation to use as they open, and the rest of the
  // reservation is returned at the segment's last beat.
  typedef struct packed {
    line_count_t       lines_free;
    line_count_t       lines_reserved;
    line_count_t       lines_in_use;
    descriptor_count_t descriptors_in_use;
    logic              room_append;
  } counts_t;

  localparam logic ROOM_AT_RESET = (HELD_LINES >= HOLD_ADMIT_LINES)
                                 && (HELD_DESCRIPTORS >= HOLD_ADMIT_DESCRIPTORS);

  line_count_t       lines_free_q;
  line_count_t       lines_reserved_q;
  line_count_t       lines_in_use_q;
  descriptor_count_t descriptors_in_use_q;
  entry_count_t      entries_in_use_q;
  logic              room_append_q;
  entry_count_t      entries_next;
  counts_t           counts_next          [4];
  counts_t           counts;

  // The hold and write strobes settle late in ingress stage 3, so the next
  // counts and room are summed for each of their four values and the strobes
  // only select one.
  for (genvar strobes = 0; strobes < 4; strobes++) begin : g_counts
    localparam logic HOLD = (strobes >= 2);
    localparam logic WRITE = (strobes % 2 == 1);

    beat_index_t    beat;
    segment_lines_t lines;
    logic           opens;
    segment_lines_t total;
    line_count_t    reserve_step;
    line_count_t    return_step;
    counts_t        next;

    assign beat = HOLD ? '0 : segment_beat_q;
    assign lines = HOLD ? '0 : segment_lines_q;
    assign opens = WRITE && (write.count != '0) && (beat == '0);
    assign total = lines + segment_lines_t'(opens);
    assign reserve_step = HOLD ? LARGEST_LINE_COUNT : '0;
    assign return_step = (WRITE && write.last) ? LARGEST_LINE_COUNT - line_count_t'(total) : '0;

    assign next.lines_free = lines_free_q - reserve_step + return_step + line_count_t'(line_give);
    assign next.lines_reserved = lines_reserved_q + reserve_step - return_step
                               - line_count_t'(opens);
    assign next.lines_in_use = lines_in_use_q + line_count_t'(opens) - line_count_t'(line_give);
    assign next.descriptors_in_use = descriptors_in_use_q + descriptor_count_t'(HOLD)
                                   - descriptor_count_t'(descriptor_give);
    assign next.room_append = (next.lines_free >= ADMIT_LINES)
                            && (next.descriptors_in_use <= ADMIT_DESCRIPTORS_IN_USE);

    assign counts_next[strobes] = next;
  end

  assign counts = counts_next[{hold_valid, write_valid}];
  assign entries_next = entries_in_use_q + entry_count_t'(hold_create) - entry_count_t'(reader_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_free_q         <= line_count_t'(HELD_LINES);
      lines_reserved_q     <= '0;
      lines_in_use_q       <= '0;
      descriptors_in_use_q <= '0;
      entries_in_use_q     <= '0;
      room_append_q        <= ROOM_AT_RESET;
    end else begin
      lines_free_q         <= counts.lines_free;
      lines_reserved_q     <= counts.lines_reserved;
      lines_in_use_q       <= counts.lines_in_use;
      descriptors_in_use_q <= counts.descriptors_in_use;
      entries_in_use_q     <= entries_next;
      room_append_q        <= counts.room_append;
    end
  end

  assign reassembly_ingress_room_append = room_append_q;
  assign reassembly_ingress_room_new = room_append_q && entry_free;

  assign reassembly_regs_status.lines = lines_in_use_q;
  assign reassembly_regs_status.descriptors = descriptors_in_use_q;
  assign reassembly_regs_status.entries = entries_in_use_q;

  // ==========================================================================
  // Unused inputs
  // ==========================================================================

  // Admission guarantees a free line and descriptor, which the checker asserts
  wire inputs_unused;

  assign inputs_unused = ^{regs_config, line_available, descriptor_available};

endmodule
