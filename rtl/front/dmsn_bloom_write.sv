// ============================================================================
// dmsn_bloom_write.sv : filter sets, repairs and clear sweeps
// ============================================================================

module dmsn_bloom_write
  import dmsn_pkg::*;
#(
    parameter int WORD_ADDRESS_BITS = HASH_BITS - $clog2(FILTER_WORD_BITS)
) (
    input  logic clk,
    input  logic rst_n,
    output logic bloom_init_done,

    input  logic          command_bloom_write_valid,
    input  filter_write_t command_bloom_write,
    output logic          bloom_command_write_ready,
    output logic          bloom_command_set_done,
    output logic          bloom_command_set_failed,

    // Filter families, holds-bits flags and clears in progress
    output filter_flags_t bloom_family,
    output filter_flags_t bloom_holds,
    output filter_flags_t filter_clearing,

    // Repairs at the scrub word
    input  logic    [WORD_ADDRESS_BITS-1:0] scrub_word,
    input  logic                            repair_valid,
    input  filter_t                         repair_filter,
    input  logic    [           HASHES-1:0] repair_segments,
    input  logic    [           HASHES-1:0] repair_copy_failed,
    output logic                            repair_ready,
    output logic                            repair_result_valid,
    output filter_t                         repair_result_filter,
    output logic    [           HASHES-1:0] repair_result_hard,

    // Shadow reads for sets and repairs, else for the scrub
    input  logic                                                              shadow_scrub_request,
    output logic                                                              shadow_scrub_read,
    output logic [FILTERS-1:0][           HASHES-1:0]                         shadow_read_enable,
    output logic [ HASHES-1:0][WORD_ADDRESS_BITS-1:0]                         shadow_read_address,
    input  logic [FILTERS-1:0][           HASHES-1:0][FILTER_STORED_BITS-1:0] shadow_a_read_data,
    input  logic [FILTERS-1:0][           HASHES-1:0][FILTER_STORED_BITS-1:0] shadow_b_read_data,

    // Writes to both shadows and every copy of a segment
    output logic [FILTERS-1:0][            HASHES-1:0] segment_write_enable,
    output logic [ HASHES-1:0][ WORD_ADDRESS_BITS-1:0] segment_write_address,
    output logic [ HASHES-1:0][FILTER_STORED_BITS-1:0] segment_write_data,

    // Parity errors met by sets and repairs
    output parity_event_t                       write_parity_event,
    output logic          [COUNT_STEP_BITS-1:0] write_repairs,
    output logic          [COUNT_STEP_BITS-1:0] write_hard
);

  localparam int OFFSET_BITS = $clog2(FILTER_WORD_BITS);
  localparam int WORDS = 1 << WORD_ADDRESS_BITS;
  localparam int SEGMENT_INDEX_BITS = $clog2(HASHES);

  typedef logic [FILTER_WORD_BITS-1:0] data_t;
  typedef logic [FILTER_STORED_BITS-1:0] word_t;
  typedef logic [WORD_ADDRESS_BITS-1:0] word_address_t;
  typedef logic [OFFSET_BITS-1:0] offset_t;
  typedef logic [HASHES-1:0] segment_mask_t;
  typedef logic [SEGMENT_INDEX_BITS-1:0] segment_t;

  function automatic logic [PARITY_LOCATION_BITS-1:0] location_of(
      input filter_t filter, input segment_t segment, input word_address_t word);
    logic [PARITY_LOCATION_BITS-1:0] location;
    location        = '0;
    location[13:10] = 4'(filter);
    location[9:7]   = 3'(segment);
    location[6:0]   = 7'(word);
    return location;
  endfunction

  function automatic logic [COUNT_STEP_BITS-1:0] count_of(input segment_mask_t mask);
    logic [COUNT_STEP_BITS-1:0] count;
    count = '0;
    for (int segment = 0; segment < HASHES; segment++) begin
      count += COUNT_STEP_BITS'(mask[segment]);
    end
    return count;
  endfunction

  // ==========================================================================
  // Command accept
  // ==========================================================================

  logic write_accept;
  logic set_accept;
  logic clear_accept;
  logic family_accept;
  logic repair_accept;

  assign write_accept  = command_bloom_write_valid && bloom_command_write_ready;
  assign set_accept    = write_accept && (command_bloom_write.op == FILTER_SET);
  assign clear_accept  = write_accept && (command_bloom_write.op == FILTER_CLEAR);
  assign family_accept = write_accept && (command_bloom_write.op == FILTER_FAMILY);

  // A repair takes a cycle with no set, and waits out a clear of its filter,
  // including one taken in the same cycle, so the sweep always passes after
  // the repaired word has landed.
  logic repair_clearing;

  always_comb begin
    repair_clearing = 1'b0;
    for (int filter = 0; filter < FILTERS; filter++) begin
      repair_clearing |= filter_clearing[filter] && repair_filter == filter_t'(filter);
    end
  end

  assign repair_ready = !set_accept && !clear_accept && !repair_clearing;
  assign repair_accept = repair_valid && repair_ready;

  // ==========================================================================
  // Shadow reads
  // ==========================================================================

  assign shadow_scrub_read = shadow_scrub_request && !set_accept && !repair_accept;

  always_comb begin
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int segment = 0; segment < HASHES; segment++) begin
        shadow_read_enable[filter][segment] =
            (set_accept && command_bloom_write.filter == filter_t'(filter))
            || (repair_accept && repair_filter == filter_t'(filter) && repair_segments[segment])
            || shadow_scrub_read;
      end
    end
    for (int segment = 0; segment < HASHES; segment++) begin
      shadow_read_address[segment] =
          set_accept ? command_bloom_write.index[segment][HASH_BITS-1:OFFSET_BITS] : scrub_word;
    end
  end

  // ==========================================================================
  // Write stage 1: pick the source word and merge
  // ==========================================================================

  logic op_valid_s1;
  logic repair_s1;
  filter_t filter_s1;
  word_address_t [HASHES-1:0] word_s1;
  offset_t [HASHES-1:0] offset_s1;
  segment_mask_t segments_s1;
  segment_mask_t copy_failed_s1;

  logic op_valid_s2;
  logic repair_s2;
  filter_t filter_s2;
  word_address_t [HASHES-1:0] word_s2;
  word_t [HASHES-1:0] data_s2;
  segment_mask_t written_s2;
  segment_mask_t lost_s2;
  segment_mask_t copy_failed_s2;

  filter_t filter_s3;
  word_address_t [HASHES-1:0] word_s3;
  word_t [HASHES-1:0] data_s3;
  segment_mask_t written_s3;

  word_t [HASHES-1:0] shadow_a;
  word_t [HASHES-1:0] shadow_b;
  segment_mask_t forward_s2;
  segment_mask_t forward_s3;
  segment_mask_t shadow_a_pass;
  segment_mask_t shadow_b_pass;
  segment_mask_t lost;
  data_t [HASHES-1:0] source;
  data_t [HASHES-1:0] merged;
  word_t [HASHES-1:0] data_next;
  segment_mask_t written_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
      op_valid_s2 <= 1'b0;
      written_s2  <= '0;
      written_s3  <= '0;
    end else begin
      op_valid_s1 <= set_accept || repair_accept;
      op_valid_s2 <= op_valid_s1;
      written_s3  <= written_s2;
      written_s2  <= '0;
      if (op_valid_s1) begin
        written_s2 <= written_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (set_accept) begin
      repair_s1      <= 1'b0;
      filter_s1      <= command_bloom_write.filter;
      segments_s1    <= '1;
      copy_failed_s1 <= '0;
      for (int segment = 0; segment < HASHES; segment++) begin
        word_s1[segment]   <= command_bloom_write.index[segment][HASH_BITS-1:OFFSET_BITS];
        offset_s1[segment] <= command_bloom_write.index[segment][OFFSET_BITS-1:0];
      end
    end else if (repair_accept) begin
      repair_s1      <= 1'b1;
      filter_s1      <= repair_filter;
      segments_s1    <= repair_segments;
      copy_failed_s1 <= repair_copy_failed;
      for (int segment = 0; segment < HASHES; segment++) begin
        word_s1[segment] <= scrub_word;
      end
    end
  end

  // The shadow read misses the two writes ahead of this one, because the
  // write just ahead lands in this cycle and the one before it landed in the
  // cycle of the read. Their words are forwarded, the newer first, and win
  // over the shadows. Otherwise shadow A is taken if it passes, else B.
  always_comb begin
    for (int segment = 0; segment < HASHES; segment++) begin
      shadow_a[segment] = '0;
      shadow_b[segment] = '0;
      for (int filter = 0; filter < FILTERS; filter++) begin
        shadow_a[segment] |= {FILTER_STORED_BITS{filter_s1 == filter_t'(filter)}}
                           & shadow_a_read_data[filter][segment];
        shadow_b[segment] |= {FILTER_STORED_BITS{filter_s1 == filter_t'(filter)}}
                           & shadow_b_read_data[filter][segment];
      end
      shadow_a_pass[segment] = !(^shadow_a[segment]);
      shadow_b_pass[segment] = !(^shadow_b[segment]);
      forward_s2[segment] = written_s2[segment] && filter_s2 == filter_s1
                          && word_s2[segment] == word_s1[segment];
      forward_s3[segment] = written_s3[segment] && filter_s3 == filter_s1
                          && word_s3[segment] == word_s1[segment];

      if (forward_s2[segment]) begin
        source[segment] = data_s2[segment][FILTER_WORD_BITS-1:0];
      end else if (forward_s3[segment]) begin
        source[segment] = data_s3[segment][FILTER_WORD_BITS-1:0];
      end else if (shadow_a_pass[segment]) begin
        source[segment] = shadow_a[segment][FILTER_WORD_BITS-1:0];
      end else begin
        source[segment] = shadow_b[segment][FILTER_WORD_BITS-1:0];
      end
      lost[segment] = segments_s1[segment] && !forward_s2[segment] && !forward_s3[segment]
                    && !shadow_a_pass[segment] && !shadow_b_pass[segment];

      merged[segment] = source[segment];
      if (!repair_s1) begin
        merged[segment] |= data_t'(1) << offset_s1[segment];
      end
      data_next[segment] = {^merged[segment], merged[segment]};
    end

    // A set that loses any segment writes none, and a repair drops only the
    // segments it lost
    if (repair_s1) begin
      written_next = segments_s1 & ~lost;
    end else begin
      written_next = (lost == '0) ? '1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_s1) begin
      repair_s2      <= repair_s1;
      filter_s2      <= filter_s1;
      word_s2        <= word_s1;
      data_s2        <= data_next;
      lost_s2        <= lost;
      copy_failed_s2 <= copy_failed_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_s2) begin
      filter_s3 <= filter_s2;
      word_s3   <= word_s2;
      data_s3   <= data_s2;
    end
  end

  // ==========================================================================
  // Write stage 2: results to the command engine and the scrub
  // ==========================================================================

  assign bloom_command_set_done = op_valid_s2 && !repair_s2;
  assign bloom_command_set_failed = bloom_command_set_done && (lost_s2 != '0);

  assign repair_result_valid = op_valid_s2 && repair_s2;
  assign repair_result_filter = filter_s2;
  assign repair_result_hard = lost_s2;

  // A failed set counts once and logs its lowest lost segment. A repair
  // counts every segment, and logs a lost segment ahead of a written one.
  segment_t lost_segment;
  segment_t written_segment;

  always_comb begin
    lost_segment    = '0;
    written_segment = '0;
    for (int segment = HASHES - 1; segment >= 0; segment--) begin
      if (lost_s2[segment]) begin
        lost_segment = segment_t'(segment);
      end
      if (written_s2[segment]) begin
        written_segment = segment_t'(segment);
      end
    end
  end

  always_comb begin
    write_parity_event = '0;
    write_repairs      = '0;
    write_hard         = '0;
    if (op_valid_s2 && !repair_s2 && lost_s2 != '0) begin
      write_parity_event.valid    = 1'b1;
      write_parity_event.array    = PARITY_SHADOW;
      write_parity_event.kind     = PARITY_ON_SET;
      write_parity_event.location = location_of(filter_s2, lost_segment, word_s2[lost_segment]);
      write_hard                  = COUNT_STEP_BITS'(1);
    end else if (op_valid_s2 && repair_s2) begin
      write_repairs = count_of(written_s2);
      write_hard    = count_of(lost_s2);
      if (lost_s2 != '0) begin
        write_parity_event.valid    = 1'b1;
        write_parity_event.array    = PARITY_SHADOW;
        write_parity_event.kind     = PARITY_HARD;
        write_parity_event.location = location_of(filter_s2, lost_segment, word_s2[lost_segment]);
      end else if (written_s2 != '0) begin
        write_parity_event.valid = 1'b1;
        write_parity_event.array = copy_failed_s2[written_segment] ? PARITY_FILTER : PARITY_SHADOW;
        write_parity_event.kind = PARITY_BY_SCRUB;
        write_parity_event.location =
            location_of(filter_s2, written_segment, word_s2[written_segment]);
      end
    end
  end

  // ==========================================================================
  // Clear sweep
  // ==========================================================================

  // Reset starts a sweep of every filter. A later clear sweeps one filter in
  // the background and yields the write port to every set or repair in its
  // write cycle. Neither reaches the filter being cleared after the clear is
  // taken, so one still in the pipeline lands before the sweep can pass its
  // word.
  logic clear_busy;
  logic clear_every;
  filter_t clear_filter;
  word_address_t clear_word;
  logic clear_start;
  logic clear_done;
  logic sweep_write;
  logic sweep_last;

  assign clear_start = clear_accept && !clear_busy;
  assign sweep_write = clear_busy && !op_valid_s2;
  assign sweep_last  = (clear_word == word_address_t'(WORDS - 1));
  assign clear_done  = sweep_write && sweep_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_busy      <= 1'b1;
      clear_every     <= 1'b1;
      clear_filter    <= '0;
      clear_word      <= '0;
      bloom_init_done <= 1'b0;
    end else begin
      if (clear_start) begin
        clear_busy   <= 1'b1;
        clear_filter <= command_bloom_write.filter;
        clear_word   <= '0;
      end else if (sweep_write) begin
        clear_word <= clear_word + word_address_t'(1);
        if (sweep_last) begin
          clear_busy      <= 1'b0;
          clear_every     <= 1'b0;
          bloom_init_done <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int filter = 0; filter < FILTERS; filter++) begin
      filter_clearing[filter] = clear_busy && (clear_every || clear_filter == filter_t'(filter));
    end
  end

  // The reset sweep holds every op. Later, only a clear of another filter
  // waits for the running clear, and a clear of the running filter is taken
  // and dropped.
  assign bloom_command_write_ready =
      !clear_every
      && !(command_bloom_write.op == FILTER_CLEAR && clear_busy
           && command_bloom_write.filter != clear_filter);

  // ==========================================================================
  // Families and holds-bits flags
  // ==========================================================================

  // Holds drops in the cycle after the last sweep write, so a set that waits
  // for it reads the cleared shadow word. A set taken in the cycle of the
  // last write would still land after it, so the set wins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bloom_family <= '0;
      bloom_holds  <= '0;
    end else begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        if (family_accept && command_bloom_write.filter == filter_t'(filter)) begin
          bloom_family[filter] <= command_bloom_write.family;
        end
        if (set_accept && command_bloom_write.filter == filter_t'(filter)) begin
          bloom_holds[filter] <= 1'b1;
        end else if (clear_done && (clear_every || clear_filter == filter_t'(filter))) begin
          bloom_holds[filter] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // RAM write ports
  // ==========================================================================

  // Cleared words are zero with parity zero
  always_comb begin
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int segment = 0; segment < HASHES; segment++) begin
        if (sweep_write) begin
          segment_write_enable[filter][segment] = filter_clearing[filter];
        end else begin
          segment_write_enable[filter][segment] =
              written_s2[segment] && (filter_s2 == filter_t'(filter));
        end
      end
    end
    for (int segment = 0; segment < HASHES; segment++) begin
      segment_write_address[segment] = sweep_write ? clear_word : word_s2[segment];
      segment_write_data[segment]    = sweep_write ? '0 : data_s2[segment];
    end
  end

endmodule
