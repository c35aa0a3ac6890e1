// ============================================================================
// dmsn_bloom_write.sv : filter set and clear sweep sequencing
// ============================================================================

module dmsn_bloom_write
  import dmsn_pkg::*;
#(
    parameter int WORD_BITS = 64,
    parameter int WORD_ADDRESS_BITS = HASH_BITS - $clog2(WORD_BITS)
) (
    input  logic clk,
    input  logic rst_n,
    output logic bloom_init_done,

    input  logic          command_bloom_write_valid,
    input  filter_write_t command_bloom_write,
    output logic          bloom_command_write_ready,

    // Filter families and holds-bits flags
    output filter_flags_t bloom_family,
    output filter_flags_t bloom_holds,

    // Shadow reads for read-modify-write
    output logic [FILTERS-1:0][           HASHES-1:0]                shadow_read_enable,
    output logic [ HASHES-1:0][WORD_ADDRESS_BITS-1:0]                shadow_read_address,
    input  logic [FILTERS-1:0][           HASHES-1:0][WORD_BITS-1:0] shadow_read_data,

    // Writes to every copy and the shadow of a segment
    output logic [FILTERS-1:0][           HASHES-1:0] segment_write_enable,
    output logic [ HASHES-1:0][WORD_ADDRESS_BITS-1:0] segment_write_address,
    output logic [ HASHES-1:0][        WORD_BITS-1:0] segment_write_data
);

  localparam int OFFSET_BITS = $clog2(WORD_BITS);
  localparam int WORDS = 1 << WORD_ADDRESS_BITS;

  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic [WORD_ADDRESS_BITS-1:0] word_address_t;
  typedef logic [OFFSET_BITS-1:0] offset_t;

  // ==========================================================================
  // Command accept
  // ==========================================================================

  logic write_accept;
  logic set_accept;
  logic clear_accept;
  logic family_accept;

  assign write_accept  = command_bloom_write_valid && bloom_command_write_ready;
  assign set_accept    = write_accept && (command_bloom_write.op == FILTER_SET);
  assign clear_accept  = write_accept && (command_bloom_write.op == FILTER_CLEAR);
  assign family_accept = write_accept && (command_bloom_write.op == FILTER_FAMILY);

  always_comb begin
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int segment = 0; segment < HASHES; segment++) begin
        shadow_read_enable[filter][segment] =
            set_accept && (command_bloom_write.filter == filter_t'(filter));
      end
    end
    for (int segment = 0; segment < HASHES; segment++) begin
      shadow_read_address[segment] = command_bloom_write.index[segment][HASH_BITS-1:OFFSET_BITS];
    end
  end

  // ==========================================================================
  // Set stage 1: merge with the shadow word
  // ==========================================================================

  logic set_valid_s1;
  filter_t set_filter_s1;
  word_address_t [HASHES-1:0] set_word_s1;
  offset_t [HASHES-1:0] set_offset_s1;

  logic set_valid_s2;
  filter_t set_filter_s2;
  word_address_t [HASHES-1:0] set_word_s2;
  word_t [HASHES-1:0] set_data_s2;

  logic set_valid_s3;
  filter_t set_filter_s3;
  word_address_t [HASHES-1:0] set_word_s3;
  word_t [HASHES-1:0] set_data_s3;

  word_t [HASHES-1:0] set_merged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_valid_s1 <= 1'b0;
      set_valid_s2 <= 1'b0;
      set_valid_s3 <= 1'b0;
    end else begin
      set_valid_s1 <= set_accept;
      set_valid_s2 <= set_valid_s1;
      set_valid_s3 <= set_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (set_accept) begin
      set_filter_s1 <= command_bloom_write.filter;
      for (int segment = 0; segment < HASHES; segment++) begin
        set_word_s1[segment]   <= command_bloom_write.index[segment][HASH_BITS-1:OFFSET_BITS];
        set_offset_s1[segment] <= command_bloom_write.index[segment][OFFSET_BITS-1:0];
      end
    end
  end

  // The shadow read misses the two sets ahead of this one, because the set
  // just ahead is written in this cycle and the one before it was written in
  // the cycle of the read. Their words are forwarded, the newer first.
  always_comb begin
    for (int segment = 0; segment < HASHES; segment++) begin
      word_t base;
      base = '0;
      for (int filter = 0; filter < FILTERS; filter++) begin
        base |= {WORD_BITS{set_filter_s1 == filter_t'(filter)}} & shadow_read_data[filter][segment];
      end
      if (set_valid_s2 && set_filter_s2 == set_filter_s1
          && set_word_s2[segment] == set_word_s1[segment]) begin
        base = set_data_s2[segment];
      end else if (set_valid_s3 && set_filter_s3 == set_filter_s1
                   && set_word_s3[segment] == set_word_s1[segment]) begin
        base = set_data_s3[segment];
      end
      set_merged[segment] = base | (word_t'(1) << set_offset_s1[segment]);
    end
  end

  always_ff @(posedge clk) begin
    if (set_valid_s1) begin
      set_filter_s2 <= set_filter_s1;
      set_word_s2   <= set_word_s1;
      set_data_s2   <= set_merged;
    end
  end

  always_ff @(posedge clk) begin
    if (set_valid_s2) begin
      set_filter_s3 <= set_filter_s2;
      set_word_s3   <= set_word_s2;
      set_data_s3   <= set_data_s2;
    end
  end

  // ==========================================================================
  // Clear sweep
  // ==========================================================================

  // Reset starts a sweep of every filter. A later clear sweeps one filter in
  // the background and yields the write port to every set in its write
  // cycle. No set reaches the filter being cleared after the clear is taken,
  // so a set still in the pipeline lands before the sweep can pass its word.
  logic clear_busy;
  logic clear_every;
  filter_t clear_filter;
  word_address_t clear_word;
  logic clear_start;
  logic clear_done;
  logic sweep_write;
  logic sweep_last;

  assign clear_start = clear_accept && !clear_busy;
  assign sweep_write = clear_busy && !set_valid_s2;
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

  always_comb begin
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int segment = 0; segment < HASHES; segment++) begin
        if (sweep_write) begin
          segment_write_enable[filter][segment] =
              clear_every || (clear_filter == filter_t'(filter));
        end else begin
          segment_write_enable[filter][segment] =
              set_valid_s2 && (set_filter_s2 == filter_t'(filter));
        end
      end
    end
    for (int segment = 0; segment < HASHES; segment++) begin
      segment_write_address[segment] = sweep_write ? clear_word : set_word_s2[segment];
      segment_write_data[segment]    = sweep_write ? '0 : set_data_s2[segment];
    end
  end

endmodule
