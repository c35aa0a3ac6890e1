// ============================================================================
// dmsn_bloom.sv : Bloom filter array with probe crossbar
// ============================================================================

module dmsn_bloom
  import dmsn_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic bloom_init_done,

    // Probes
    input logic          hash_bloom_valid,
    input scan_beat_t    hash_bloom_beat,
    input probe_mask_t   hash_bloom_window_valid,
    input probe_hash_t   hash_bloom_hash,
    input class_family_t hash_bloom_family,

    // Filter writes
    input  logic          command_bloom_write_valid,
    input  filter_write_t command_bloom_write,
    output logic          bloom_command_write_ready,

    // Filter families and holds-bits flags
    output filter_flags_t bloom_family,
    output filter_flags_t bloom_holds,

    // Probe results
    output logic        bloom_collector_valid,
    output scan_beat_t  bloom_collector_beat,
    output probe_mask_t bloom_collector_hit
);

  // ==========================================================================
  // Geometry
  // ==========================================================================

  localparam int WORD_BITS = 64;
  localparam int OFFSET_BITS = $clog2(WORD_BITS);
  localparam int WORDS = SEGMENT_BITS / WORD_BITS;
  localparam int WORD_ADDRESS_BITS = HASH_BITS - OFFSET_BITS;

  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic [WORD_ADDRESS_BITS-1:0] word_address_t;
  typedef logic [OFFSET_BITS-1:0] offset_t;

  if (2 * COPIES != BEAT_BYTES) begin : g_copy_check
    $error("filter copies must give one read port per beat byte");
  end

  // Probe families are checked against the filters and not used here
  wire family_unused;
  assign family_unused = ^hash_bloom_family;

  // ==========================================================================
  // Probe stage 1: class-to-filter crossbar
  // ==========================================================================

  // Filter f answers for class c when the beat's map sends c to f. The spare
  // filter matches no class and is not read.
  logic [FILTERS-1:0][CLASSES-1:0] probe_select;
  word_address_t [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0] probe_word;
  offset_t [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0] probe_offset;
  logic [FILTERS-1:0][BEAT_BYTES-1:0] probe_enable;

  always_comb begin
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int index = 0; index < CLASSES; index++) begin
        probe_select[filter][index] = (hash_bloom_beat.meta.map[index] == filter_t'(filter));
      end
    end
  end

  always_comb begin
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int position = 0; position < BEAT_BYTES; position++) begin
        probe_enable[filter][position] =
            |(probe_select[filter] & hash_bloom_window_valid[position]);
        for (int hash = 0; hash < HASHES; hash++) begin
          hash_t selected;
          selected = '0;
          for (int index = 0; index < CLASSES; index++) begin
            selected |= {HASH_BITS{probe_select[filter][index]}}
                      & hash_bloom_hash[position][index][hash];
          end
          probe_word[filter][hash][position]   = selected[HASH_BITS-1:OFFSET_BITS];
          probe_offset[filter][hash][position] = selected[OFFSET_BITS-1:0];
        end
      end
    end
  end

  logic valid_s1;
  word_address_t [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0] probe_word_s1;
  offset_t [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0] probe_offset_s1;
  logic [FILTERS-1:0][BEAT_BYTES-1:0] probe_enable_s1;
  scan_beat_t beat_s1;
  probe_mask_t window_valid_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= hash_bloom_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hash_bloom_valid) begin
      probe_word_s1   <= probe_word;
      probe_offset_s1 <= probe_offset;
      probe_enable_s1 <= probe_enable;
      beat_s1         <= hash_bloom_beat;
      window_valid_s1 <= hash_bloom_window_valid;
    end
  end

  // ==========================================================================
  // Probe stage 2: segment reads
  // ==========================================================================

  logic valid_s2;
  word_t [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0] probe_data;
  offset_t [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0] probe_offset_s2;
  scan_beat_t beat_s2;
  probe_mask_t window_valid_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      probe_offset_s2 <= probe_offset_s1;
      beat_s2         <= beat_s1;
      window_valid_s2 <= window_valid_s1;
    end
  end

  // ==========================================================================
  // Write path
  // ==========================================================================

  logic [FILTERS-1:0][HASHES-1:0] segment_write_enable;
  word_address_t [HASHES-1:0] segment_write_address;
  word_t [HASHES-1:0] segment_write_data;
  logic [FILTERS-1:0][HASHES-1:0] shadow_read_enable;
  word_address_t [HASHES-1:0] shadow_read_address;
  word_t [FILTERS-1:0][HASHES-1:0] shadow_read_data;

  dmsn_bloom_write #(
      .WORD_BITS        (WORD_BITS),
      .WORD_ADDRESS_BITS(WORD_ADDRESS_BITS)
  ) u_write (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .bloom_init_done          (bloom_init_done),
      .command_bloom_write_valid(command_bloom_write_valid),
      .command_bloom_write      (command_bloom_write),
      .bloom_command_write_ready(bloom_command_write_ready),
      .bloom_family             (bloom_family),
      .bloom_holds              (bloom_holds),
      .shadow_read_enable       (shadow_read_enable),
      .shadow_read_address      (shadow_read_address),
      .shadow_read_data         (shadow_read_data),
      .segment_write_enable     (segment_write_enable),
      .segment_write_address    (segment_write_address),
      .segment_write_data       (segment_write_data)
  );

  // ==========================================================================
  // Filter RAMs
  // ==========================================================================

  // Copy c serves beat positions 2c and 2c + 1 on its two read ports. The
  // shadow is read only by the write path.
  for (genvar filter = 0; filter < FILTERS; filter++) begin : g_filter
    for (genvar segment = 0; segment < HASHES; segment++) begin : g_segment
      dmsn_ram_1r1w #(
          .DEPTH(WORDS),
          .WIDTH(WORD_BITS)
      ) u_shadow (
          .clk          (clk),
          .write_enable (segment_write_enable[filter][segment]),
          .write_address(segment_write_address[segment]),
          .write_data   (segment_write_data[segment]),
          .read_enable  (shadow_read_enable[filter][segment]),
          .read_address (shadow_read_address[segment]),
          .read_data    (shadow_read_data[filter][segment])
      );

      for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
        logic [1:0] copy_read_enable;
        word_address_t [1:0] copy_read_address;
        word_t [1:0] copy_read_data;

        for (genvar port = 0; port < 2; port++) begin : g_port
          assign copy_read_enable[port] = valid_s1 && probe_enable_s1[filter][2*copy+port];
          assign copy_read_address[port] = probe_word_s1[filter][segment][2*copy+port];
          assign probe_data[filter][segment][2*copy+port] = copy_read_data[port];
        end

        dmsn_ram_2r1w #(
            .DEPTH(WORDS),
            .WIDTH(WORD_BITS)
        ) u_copy (
            .clk          (clk),
            .write_enable (segment_write_enable[filter][segment]),
            .write_address(segment_write_address[segment]),
            .write_data   (segment_write_data[segment]),
            .read_enable  (copy_read_enable),
            .read_address (copy_read_address),
            .read_data    (copy_read_data)
        );
      end
    end
  end

  // ==========================================================================
  // Probe stage 3: bit select
  // ==========================================================================

  logic valid_s3;
  logic [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0] probe_bit;
  logic [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0] probe_bit_s3;
  scan_beat_t beat_s3;
  probe_mask_t window_valid_s3;

  always_comb begin
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int hash = 0; hash < HASHES; hash++) begin
        for (int position = 0; position < BEAT_BYTES; position++) begin
          probe_bit[filter][hash][position] =
              probe_data[filter][hash][position][probe_offset_s2[filter][hash][position]];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      probe_bit_s3    <= probe_bit;
      beat_s3         <= beat_s2;
      window_valid_s3 <= window_valid_s2;
    end
  end

  // ==========================================================================
  // Probe stage 4: segment AND and class results
  // ==========================================================================

  logic [FILTERS-1:0][BEAT_BYTES-1:0] filter_hit;
  probe_mask_t hit;

  always_comb begin
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int position = 0; position < BEAT_BYTES; position++) begin
        filter_hit[filter][position] = 1'b1;
        for (int hash = 0; hash < HASHES; hash++) begin
          filter_hit[filter][position] &= probe_bit_s3[filter][hash][position];
        end
      end
    end
  end

  always_comb begin
    for (int position = 0; position < BEAT_BYTES; position++) begin
      for (int index = 0; index < CLASSES; index++) begin
        logic found;
        found = 1'b0;
        for (int filter = 0; filter < FILTERS; filter++) begin
          found |= (beat_s3.meta.map[index] == filter_t'(filter)) && filter_hit[filter][position];
        end
        hit[position][index] = found && window_valid_s3[position][index];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bloom_collector_valid <= 1'b0;
    end else begin
      bloom_collector_valid <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      bloom_collector_beat <= beat_s3;
      bloom_collector_hit  <= hit;
    end
  end

endmodule
