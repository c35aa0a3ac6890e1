// ============================================================================
// dmsn_collector.sv : hit FIFO and candidate emission
// ============================================================================

module dmsn_collector
  import dmsn_pkg::*;
  import dmsn_hash_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 bloom_collector_valid,
    input  scan_beat_t           bloom_collector_beat,
    input  probe_mask_t          bloom_collector_hit,
    input  logic                 bloom_collector_fail,
    output logic           [1:0] collector_ingress_credit,
    output logic                 collector_ingress_lower,
    output tag_t                 collector_ingress_lower_tag,
    input  logic                 release_collector_free,
    output logic                 collector_tracker_valid,
    output candidate_t           collector_tracker_candidate,
    input  logic                 tracker_collector_ready,
    output logic                 collector_release_policed_valid,
    output tag_t                 collector_release_policed_tag,
    output logic                 collector_release_policed_flag,
    output counter_steps_t       collector_counts
);

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================

  localparam int HIT_BITS = BEAT_BYTES * CLASSES;
  localparam int HIT_INDEX_BITS = $clog2(HIT_BITS);
  localparam int POSITION_BITS = $clog2(BEAT_BYTES);
  localparam int CLASS_SELECT_BITS = $clog2(CLASSES);
  localparam int DEPTH = COLLECTOR_DEPTH;
  localparam int POINTER_BITS = $clog2(DEPTH);
  localparam int COUNT_BITS = $clog2(DEPTH + 1);
  localparam int CREDIT_BITS = REORDER_BITS + 1;
  localparam int SKIP_COUNT_BITS = $clog2(HIT_BITS + 1);
  localparam int KEY_BYTES = MAX_CLASS_LENGTH;
  localparam int KEY_BITS = 8 * KEY_BYTES;

  // The pointers wrap by overflow
  if (DEPTH != (1 << POINTER_BITS)) begin : g_depth_check
    $error("collector depth must be a power of two");
  end

  typedef logic [KEY_BYTES-1:0] key_mask_t;
  typedef byte_t [KEY_BYTES-1:0] key_t;
  typedef logic [BUCKET_HASH_BITS-1:0][KEY_BITS-1:0] hash_columns_t;

  // Hit FIFO words: the scan part and the byte part live in separate RAMs
  typedef struct packed {
    probe_mask_t hit;
    tag_t        tag;
    pos_t        offset;
    logic        last;
  } hit_entry_t;

  typedef struct packed {
    window_bytes_t folded;
    window_bytes_t raw;
  } byte_entry_t;

  // Key bytes taken by each class, distance 0 being the end byte
  function automatic key_mask_t class_key_mask(input int index);
    key_mask_t mask;
    for (int distance = 0; distance < KEY_BYTES; distance++) begin
      mask[distance] = (distance < class_length(index));
    end
    return mask;
  endfunction

  // Bucket matrix bits gathered per hash output bit
  function automatic hash_columns_t bucket_columns();
    hash_columns_t columns;
    for (int out_bit = 0; out_bit < BUCKET_HASH_BITS; out_bit++) begin
      for (int distance = 0; distance < KEY_BYTES; distance++) begin
        for (int byte_bit = 0; byte_bit < 8; byte_bit++) begin
          columns[out_bit][8*distance+byte_bit] = BUCKET_MATRIX[distance][byte_bit][out_bit];
        end
      end
    end
    return columns;
  endfunction

  localparam hash_columns_t HASH_COLUMNS = bucket_columns();

  function automatic logic hash_bit(input key_t key, input class_t class_index, input int out_bit);
    return (^(KEY_BITS'(key) & HASH_COLUMNS[out_bit])) ^ CLASS_CONSTANT[class_index][out_bit];
  endfunction

  function automatic bucket_t bucket_index(input key_t key, input class_t class_index);
    bucket_t bucket;
    for (int out_bit = 0; out_bit < BUCKET_BITS; out_bit++) begin
      bucket[out_bit] = hash_bit(key, class_index, out_bit);
    end
    return bucket;
  endfunction

  function automatic fp_t fingerprint(input key_t key, input class_t class_index);
    fp_t fp;
    for (int out_bit = 0; out_bit < FP_BITS; out_bit++) begin
      fp[out_bit] = hash_bit(key, class_index, BUCKET_HASH_BITS - FP_BITS + out_bit);
    end
    return fp;
  endfunction

  // ==========================================================================
  // Hit FIFO write
  // ==========================================================================

  hit_entry_t                     write_hit_entry;
  byte_entry_t                    write_byte_entry;
  logic                           beat_keep;
  logic                           beat_drop;
  logic        [POINTER_BITS-1:0] write_pointer_q;

  assign beat_keep = bloom_collector_valid
                   && ((|bloom_collector_hit) || bloom_collector_beat.meta.last);
  assign beat_drop = bloom_collector_valid && !beat_keep;

  assign write_hit_entry.hit = bloom_collector_hit;
  assign write_hit_entry.tag = bloom_collector_beat.meta.tag;
  assign write_hit_entry.offset = bloom_collector_beat.meta.offset;
  assign write_hit_entry.last = bloom_collector_beat.meta.last;
  assign write_byte_entry.folded = bloom_collector_beat.folded;
  assign write_byte_entry.raw = bloom_collector_beat.raw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (beat_keep) begin
      write_pointer_q <= write_pointer_q + 1'b1;
    end
  end

  // ==========================================================================
  // Head beat
  // ==========================================================================

  // The hit RAM's read register is the head beat. Its data holds between
  // reads, and the next read is issued in the cycle the head beat finishes.
  hit_entry_t                        head_entry;
  byte_entry_t                       gather_bytes;
  logic                              head_valid_q;
  logic                              head_load;
  logic        [   POINTER_BITS-1:0] head_index_q;
  logic        [   POINTER_BITS-1:0] read_pointer_q;
  logic        [     COUNT_BITS-1:0] unread_q;
  logic        [       HIT_BITS-1:0] consumed_q;
  logic        [       HIT_BITS-1:0] remaining;
  logic                              hit_found;
  logic                              hit_more;
  logic        [       HIT_BITS-1:0] hit_pick;
  logic        [ HIT_INDEX_BITS-1:0] hit_index;
  logic                              pipe_advance;
  logic                              slot_available;
  logic                              emit;
  logic                              emit_candidate;
  logic                              beat_done;
  logic                              needs_item;
  logic                              advance;
  logic                              head_spend;
  group_t                            head_group;
  logic                              blocked;
  logic                              final_take;
  logic                              skip;
  logic                              skip_charged;
  group_t                            skip_group;
  logic        [SKIP_COUNT_BITS-1:0] skip_count;
  logic        [   POINTER_BITS-1:0] second_pointer;
  logic        [   POINTER_BITS-1:0] read_address;
  logic                              head_dropping;

  dmsn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(hit_entry_t))
  ) u_hit_ram (
      .clk          (clk),
      .write_enable (beat_keep),
      .write_address(write_pointer_q),
      .write_data   (write_hit_entry),
      .read_enable  (head_load),
      .read_address (read_address),
      .read_data    (head_entry)
  );

  dmsn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(byte_entry_t))
  ) u_byte_ram (
      .clk          (clk),
      .write_enable (beat_keep),
      .write_address(write_pointer_q),
      .write_data   (write_byte_entry),
      .read_enable  (emit_candidate),
      .read_address (head_index_q),
      .read_data    (gather_bytes)
  );

  assign remaining = HIT_BITS'(head_entry.hit) & ~consumed_q;

  dmsn_collector_select #(
      .HIT_BITS  (HIT_BITS),
      .INDEX_BITS(HIT_INDEX_BITS)
  ) u_select (
      .remaining(remaining),
      .found    (hit_found),
      .more     (hit_more),
      .pick     (hit_pick),
      .index    (hit_index)
  );

  // One item a cycle. The final candidate of a last beat ends the packet, and
  // a last beat without hits sends a bare mark instead. A beat with neither
  // never enters the FIFO.
  //
  // Policing stops a beat at its last kept hit and drops the rest in that
  // cycle. A blocked beat that is not a packet's last sends nothing and
  // retires at once, so it needs neither a slot nor the pipeline. A non-last
  // head beat always has a hit left, so the item test needs no select output.
  assign needs_item = head_entry.last || !blocked;
  assign advance = head_valid_q && (!needs_item || (pipe_advance && slot_available));
  assign emit = advance && needs_item;
  assign emit_candidate = emit && hit_found && !blocked;
  assign beat_done = advance && (blocked || !hit_more || final_take);
  assign head_load = (unread_q != '0) && (!head_valid_q || beat_done);

  // A skipped beat is read past, so the RAM reads the beat after it
  assign second_pointer = read_pointer_q + 1'b1;
  assign read_address = skip ? second_pointer : read_pointer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      read_pointer_q <= '0;
      unread_q <= '0;
      consumed_q <= '0;
    end else begin
      if (head_load) begin
        head_valid_q   <= 1'b1;
        read_pointer_q <= read_address + 1'b1;
      end else if (beat_done) begin
        head_valid_q <= 1'b0;
      end
      unread_q <= unread_q + COUNT_BITS'(beat_keep) - COUNT_BITS'(head_load) - COUNT_BITS'(skip);
      if (beat_done) begin
        consumed_q <= '0;
      end else if (emit_candidate) begin
        consumed_q <= consumed_q | hit_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_index_q <= read_address;
    end
  end

  // Ingress credits, one for a dropped beat, a finished beat and a skipped
  // beat. The port returns two a cycle, and the rest wait, which a run of
  // skips over a full FIFO can stretch to half its depth.
  localparam logic [COUNT_BITS:0] CREDITS_A_CYCLE = 2;

  logic [COUNT_BITS:0] credit_total;
  logic [COUNT_BITS-1:0] credit_owed_q;
  logic credit_over;

  assign credit_total = {1'b0, credit_owed_q} + {{COUNT_BITS{1'b0}}, beat_drop}
                      + {{COUNT_BITS{1'b0}}, beat_done} + {{COUNT_BITS{1'b0}}, skip};
  assign credit_over = credit_total > CREDITS_A_CYCLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collector_ingress_credit <= '0;
      credit_owed_q <= '0;
    end else begin
      collector_ingress_credit <= credit_over ? 2'd2 : credit_total[1:0];
      credit_owed_q <= credit_over ? COUNT_BITS'(credit_total - CREDITS_A_CYCLE) : '0;
    end
  end

  // Packets that raise no candidate
  logic packet_raised_q;
  logic packet_end;

  assign packet_end = beat_done && head_entry.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_raised_q <= 1'b0;
      collector_ingress_lower <= 1'b0;
    end else begin
      if (packet_end) begin
        packet_raised_q <= 1'b0;
      end else if (emit_candidate) begin
        packet_raised_q <= 1'b1;
      end
      collector_ingress_lower <= packet_end && !emit_candidate && !packet_raised_q;
    end
  end

  always_ff @(posedge clk) begin
    if (packet_end) begin
      collector_ingress_lower_tag <= head_entry.tag;
    end
  end

  // ==========================================================================
  // Policing
  // ==========================================================================

  dmsn_police #(
      .DEPTH   (DEPTH),
      .HIT_BITS(HIT_BITS)
  ) u_police (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_valid    (bloom_collector_valid),
      .beat_keep     (beat_keep),
      .beat_last     (bloom_collector_beat.meta.last),
      .beat_fail     (bloom_collector_fail),
      .beat_hit      (HIT_BITS'(bloom_collector_hit)),
      .beat_police   (bloom_collector_beat.meta.police),
      .write_pointer (write_pointer_q),
      .head_load     (head_load),
      .read_pointer  (read_pointer_q),
      .second_present(unread_q[COUNT_BITS-1:1] != '0),
      .head_dropping (head_dropping),
      .head_valid    (head_valid_q),
      .head_last     (head_entry.last),
      .emit_candidate(emit_candidate),
      .beat_done     (beat_done),
      .head_spend    (head_spend),
      .head_group    (head_group),
      .blocked       (blocked),
      .final_take    (final_take),
      .skip          (skip),
      .skip_charged  (skip_charged),
      .skip_group    (skip_group),
      .skip_count    (skip_count)
  );

  // Hits dropped under a charge. A blocked beat drops every remaining hit,
  // and a beat stopped at its last kept hit drops the hits after it.
  logic                          drop_any;
  logic                          drop_valid;
  logic           [HIT_BITS-1:0] drop_mask;
  logic                          packet_policed_q;
  logic                          policed_valid_q;
  tag_t                          policed_tag_q;
  logic                          policed_flag_q;
  counter_steps_t                police_counts;

  assign drop_valid = beat_done && head_spend;
  assign drop_any = drop_valid && (blocked ? hit_found : (final_take && hit_more));
  assign head_dropping = drop_any;
  assign drop_mask = remaining & ~(emit_candidate ? hit_pick : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_policed_q <= 1'b0;
      policed_valid_q  <= 1'b0;
      policed_flag_q   <= 1'b0;
    end else begin
      // A skip may start the next packet in the cycle that ends this one
      if (skip && skip_charged) begin
        packet_policed_q <= 1'b1;
      end else if (packet_end) begin
        packet_policed_q <= 1'b0;
      end else if (drop_any) begin
        packet_policed_q <= 1'b1;
      end
      policed_valid_q <= packet_end;
      policed_flag_q  <= packet_end && (packet_policed_q || drop_any);
    end
  end

  always_ff @(posedge clk) begin
    if (packet_end) begin
      policed_tag_q <= head_entry.tag;
    end
  end

  assign collector_release_policed_valid = policed_valid_q;
  assign collector_release_policed_tag   = policed_tag_q;
  assign collector_release_policed_flag  = policed_flag_q;

  dmsn_police_count #(
      .HIT_BITS(HIT_BITS)
  ) u_police_count (
      .clk          (clk),
      .rst_n        (rst_n),
      .drop_valid   (drop_any),
      .drop_group   (head_group),
      .drop_mask    (drop_mask),
      .skip_valid   (skip && skip_charged),
      .skip_group   (skip_group),
      .skip_count   (skip_count),
      .policed      (policed_flag_q),
      .police_counts(police_counts)
  );

  // ==========================================================================
  // Reorder slots
  // ==========================================================================

  logic        [CREDIT_BITS-1:0] slot_credit_q;
  slot_index_t                   slot_q;

  assign slot_available = (slot_credit_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_credit_q <= CREDIT_BITS'(REORDER_ENTRIES);
      slot_q <= '0;
    end else begin
      if (emit != release_collector_free) begin
        slot_credit_q <= emit ? slot_credit_q - 1'b1 : slot_credit_q + 1'b1;
      end
      if (emit) begin
        slot_q <= slot_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Gather stage
  // ==========================================================================

  logic                            gather_valid_q;
  logic                            gather_mark_q;
  logic                            gather_last_q;
  tag_t                            gather_tag_q;
  pos_t                            gather_offset_q;
  logic        [POSITION_BITS-1:0] gather_position_q;
  class_t                          gather_class_q;
  slot_index_t                     gather_slot_q;
  key_t                            gather_folded;
  key_t                            gather_raw;
  key_mask_t                       gather_key_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_valid_q <= 1'b0;
    end else if (pipe_advance) begin
      gather_valid_q <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      gather_mark_q <= !emit_candidate;
      gather_last_q <= packet_end;
      gather_tag_q <= head_entry.tag;
      gather_offset_q <= head_entry.offset;
      gather_position_q <= hit_index[HIT_INDEX_BITS-1-:POSITION_BITS];
      gather_class_q <= class_t'(hit_index[CLASS_SELECT_BITS-1:0]);
      gather_slot_q <= slot_q;
    end
  end

  // Class window bytes, masked to the class length
  always_comb begin
    gather_key_mask = '0;
    for (int index = 0; index < CLASSES; index++) begin
      if (gather_class_q == class_t'(index)) begin
        gather_key_mask = class_key_mask(index);
      end
    end
    for (int distance = 0; distance < KEY_BYTES; distance++) begin
      gather_folded[distance] = gather_key_mask[distance]
          ? gather_bytes.folded[HISTORY_BYTES-distance+int'(gather_position_q)] : '0;
      gather_raw[distance] = gather_key_mask[distance]
          ? gather_bytes.raw[HISTORY_BYTES-distance+int'(gather_position_q)] : '0;
    end
  end

  // ==========================================================================
  // Hash stage
  // ==========================================================================

  logic        hash_valid_q;
  logic        hash_mark_q;
  logic        hash_last_q;
  tag_t        hash_tag_q;
  pos_t        hash_end_pos_q;
  class_t      hash_class_q;
  slot_index_t hash_slot_q;
  key_t        hash_folded_q;
  key_t        hash_raw_q;
  candidate_t  hash_candidate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_valid_q <= 1'b0;
    end else if (pipe_advance) begin
      hash_valid_q <= gather_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_advance && gather_valid_q) begin
      hash_mark_q <= gather_mark_q;
      hash_last_q <= gather_last_q;
      hash_tag_q <= gather_tag_q;
      hash_end_pos_q <= gather_offset_q + pos_t'(gather_position_q);
      hash_class_q <= gather_class_q;
      hash_slot_q <= gather_slot_q;
      hash_folded_q <= gather_folded;
      hash_raw_q <= gather_raw;
    end
  end

  assign hash_candidate.mark = hash_mark_q;
  assign hash_candidate.last = hash_last_q;
  assign hash_candidate.tag = hash_tag_q;
  assign hash_candidate.end_pos = hash_end_pos_q;
  assign hash_candidate.class_index = hash_class_q;
  assign hash_candidate.bucket = bucket_index(hash_folded_q, hash_class_q);
  assign hash_candidate.fp_folded = fingerprint(hash_folded_q, hash_class_q);
  assign hash_candidate.fp_exact = fingerprint(hash_raw_q, hash_class_q);
  assign hash_candidate.slot = hash_slot_q;

  // ==========================================================================
  // Output skid
  // ==========================================================================

  // The pipeline advances on the skid register alone, so the tracker's ready
  // reaches only the two output registers.
  logic       output_valid_q;
  candidate_t output_candidate_q;
  logic       skid_valid_q;
  candidate_t skid_candidate_q;
  logic       output_take;
  logic       hash_push;

  assign pipe_advance = !skid_valid_q;
  assign hash_push = pipe_advance && hash_valid_q;
  assign output_take = !output_valid_q || tracker_collector_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid_q <= 1'b0;
      skid_valid_q   <= 1'b0;
    end else begin
      if (output_take) begin
        output_valid_q <= skid_valid_q || hash_push;
        skid_valid_q   <= 1'b0;
      end else if (hash_push) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (output_take && (skid_valid_q || hash_push)) begin
      output_candidate_q <= skid_valid_q ? skid_candidate_q : hash_candidate;
    end
    if (!output_take && hash_push) begin
      skid_candidate_q <= hash_candidate;
    end
  end

  assign collector_tracker_valid = output_valid_q;
  assign collector_tracker_candidate = output_candidate_q;

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic candidate_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_sent_q <= 1'b0;
    end else begin
      candidate_sent_q <= output_valid_q && tracker_collector_ready && !output_candidate_q.mark;
    end
  end

  always_comb begin
    collector_counts = police_counts;
    collector_counts[COUNT_CANDIDATES] = COUNT_STEP_BITS'(candidate_sent_q);
  end

endmodule
