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

    // Set completions to the command engine
    output logic bloom_command_set_done,
    output logic bloom_command_set_failed,

    // Probe results
    output logic        bloom_collector_valid,
    output scan_beat_t  bloom_collector_beat,
    output probe_mask_t bloom_collector_hit,
    output logic        bloom_collector_fail,

    // Scrub, counters, causes and parity errors
    input  logic           regs_bloom_scrub_enable,
    output counter_steps_t bloom_counts,
    output causes_t        bloom_causes,
    output parity_event_t  bloom_regs_parity_event
);

  // ==========================================================================
  // Geometry
  // ==========================================================================

  localparam int OFFSET_BITS = $clog2(FILTER_WORD_BITS);
  localparam int WORDS = SEGMENT_BITS / FILTER_WORD_BITS;
  localparam int WORD_ADDRESS_BITS = HASH_BITS - OFFSET_BITS;
  localparam int SEGMENT_INDEX_BITS = $clog2(HASHES);

  // Whole segments of 128 words sit in one 128 x 64 register file
  localparam int MACRO_DEPTH = (WORDS % 128 == 0) ? 128 : 64;

  // The scrub takes checks again SCRUB_SETTLE + 3 cycles after the last
  // repair it issued. The repair is written at the end of its second cycle
  // and a check returns two cycles after its read, so 2 is the least value
  // that works, and 4 leaves a margin.
  localparam int SCRUB_SETTLE = 4;

  typedef logic [FILTER_WORD_BITS-1:0] data_t;
  typedef logic [FILTER_STORED_BITS-1:0] word_t;
  typedef logic [WORD_ADDRESS_BITS-1:0] word_address_t;
  typedef logic [OFFSET_BITS-1:0] offset_t;
  typedef logic [SEGMENT_INDEX_BITS-1:0] segment_t;
  typedef logic [FILTERS-1:0][HASHES-1:0] segment_flags_t;

  function automatic logic [PARITY_LOCATION_BITS-1:0] location_of(
      input filter_t filter, input segment_t segment, input word_address_t word);
    logic [PARITY_LOCATION_BITS-1:0] location;
    location        = '0;
    location[13:10] = 4'(filter);
    location[9:7]   = 3'(segment);
    location[6:0]   = 7'(word);
    return location;
  endfunction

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

  // ==========================================================================
  // Scrub and write path nets
  // ==========================================================================

  logic scrub_active;
  word_address_t scrub_word;

  logic [FILTERS-1:0][HASHES-1:0] segment_write_enable;
  word_address_t [HASHES-1:0] segment_write_address;
  word_t [HASHES-1:0] segment_write_data;
  logic shadow_scrub_request;
  logic shadow_scrub_read;
  logic [FILTERS-1:0][HASHES-1:0] shadow_read_enable;
  word_address_t [HASHES-1:0] shadow_read_address;
  word_t [FILTERS-1:0][HASHES-1:0] shadow_a_read_data;
  word_t [FILTERS-1:0][HASHES-1:0] shadow_b_read_data;
  filter_flags_t filter_clearing;

  logic repair_valid;
  filter_t repair_filter;
  logic [HASHES-1:0] repair_segments;
  logic [HASHES-1:0] repair_copy_failed;
  logic repair_ready;
  logic repair_result_valid;
  filter_t repair_result_filter;
  logic [HASHES-1:0] repair_result_hard;

  parity_event_t write_parity_event;
  logic [COUNT_STEP_BITS-1:0] write_repairs;
  logic [COUNT_STEP_BITS-1:0] write_hard;

  // ==========================================================================
  // Probe stage 1 registers
  // ==========================================================================

  logic valid_s1;
  logic scrub_s1;
  word_address_t scrub_word_s1;
  word_address_t [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0] probe_word_s1;
  offset_t [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0] probe_offset_s1;
  logic [FILTERS-1:0][BEAT_BYTES-1:0] probe_enable_s1;
  scan_beat_t beat_s1;
  probe_mask_t window_valid_s1;

  // A cycle without a probe read loads the scrub word into every read
  // address, so the idle read stage checks the pointer word on every port
  // without a mux in front of the RAM address pins. A beat with no byte to
  // probe leaves the ports to the scrub too, because a stream of such beats
  // must not hold the scrub off.
  logic probe_any;

  assign probe_any = hash_bloom_valid && (hash_bloom_window_valid != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1        <= 1'b0;
      scrub_s1        <= 1'b0;
      probe_enable_s1 <= '0;
    end else begin
      valid_s1 <= hash_bloom_valid;
      scrub_s1 <= !probe_any && scrub_active;
      for (int filter = 0; filter < FILTERS; filter++) begin
        for (int position = 0; position < BEAT_BYTES; position++) begin
          probe_enable_s1[filter][position] <=
              probe_any ? probe_enable[filter][position] : scrub_active;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    scrub_word_s1 <= scrub_word;
    if (hash_bloom_valid) begin
      probe_offset_s1 <= probe_offset;
      beat_s1         <= hash_bloom_beat;
      window_valid_s1 <= hash_bloom_window_valid;
    end
    if (probe_any) begin
      probe_word_s1 <= probe_word;
    end else begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        for (int hash = 0; hash < HASHES; hash++) begin
          for (int position = 0; position < BEAT_BYTES; position++) begin
            probe_word_s1[filter][hash][position] <= scrub_word;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Probe stage 2: segment reads
  // ==========================================================================

  logic valid_s2;
  logic scrub_s2;
  word_address_t scrub_word_s2;
  word_t [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0] probe_data;
  offset_t [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0] probe_offset_s2;
  logic [FILTERS-1:0][BEAT_BYTES-1:0] probe_enable_s2;
  segment_flags_t written_s2;
  scan_beat_t beat_s2;
  probe_mask_t window_valid_s2;

  // Segments written in the cycle of the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2        <= 1'b0;
      scrub_s2        <= 1'b0;
      probe_enable_s2 <= '0;
      written_s2      <= '0;
    end else begin
      valid_s2        <= valid_s1;
      scrub_s2        <= scrub_s1;
      probe_enable_s2 <= probe_enable_s1;
      written_s2      <= segment_write_enable;
    end
  end

  always_ff @(posedge clk) begin
    scrub_word_s2 <= scrub_word_s1;
    if (valid_s1) begin
      probe_offset_s2 <= probe_offset_s1;
      beat_s2         <= beat_s1;
      window_valid_s2 <= window_valid_s1;
    end
  end

  // ==========================================================================
  // Write path
  // ==========================================================================

  assign shadow_scrub_request = scrub_active;

  dmsn_bloom_write #(
      .WORD_ADDRESS_BITS(WORD_ADDRESS_BITS)
  ) u_write (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .bloom_init_done          (bloom_init_done),
      .command_bloom_write_valid(command_bloom_write_valid),
      .command_bloom_write      (command_bloom_write),
      .bloom_command_write_ready(bloom_command_write_ready),
      .bloom_command_set_done   (bloom_command_set_done),
      .bloom_command_set_failed (bloom_command_set_failed),
      .bloom_family             (bloom_family),
      .bloom_holds              (bloom_holds),
      .filter_clearing          (filter_clearing),
      .scrub_word               (scrub_word),
      .repair_valid             (repair_valid),
      .repair_filter            (repair_filter),
      .repair_segments          (repair_segments),
      .repair_copy_failed       (repair_copy_failed),
      .repair_ready             (repair_ready),
      .repair_result_valid      (repair_result_valid),
      .repair_result_filter     (repair_result_filter),
      .repair_result_hard       (repair_result_hard),
      .shadow_scrub_request     (shadow_scrub_request),
      .shadow_scrub_read        (shadow_scrub_read),
      .shadow_read_enable       (shadow_read_enable),
      .shadow_read_address      (shadow_read_address),
      .shadow_a_read_data       (shadow_a_read_data),
      .shadow_b_read_data       (shadow_b_read_data),
      .segment_write_enable     (segment_write_enable),
      .segment_write_address    (segment_write_address),
      .segment_write_data       (segment_write_data),
      .write_parity_event       (write_parity_event),
      .write_repairs            (write_repairs),
      .write_hard               (write_hard)
  );

  // ==========================================================================
  // Filter RAMs
  // ==========================================================================

  // Copy c serves beat positions 2c and 2c + 1 on its two read ports. The
  // shadows are read by the write path and the scrub.
  for (genvar filter = 0; filter < FILTERS; filter++) begin : g_filter
    for (genvar segment = 0; segment < HASHES; segment++) begin : g_segment
      dmsn_ram_1r1w #(
          .DEPTH      (WORDS),
          .WIDTH      (FILTER_STORED_BITS),
          .MACRO_DEPTH(MACRO_DEPTH)
      ) u_shadow_a (
          .clk          (clk),
          .write_enable (segment_write_enable[filter][segment]),
          .write_address(segment_write_address[segment]),
          .write_data   (segment_write_data[segment]),
          .read_enable  (shadow_read_enable[filter][segment]),
          .read_address (shadow_read_address[segment]),
          .read_data    (shadow_a_read_data[filter][segment])
      );

      dmsn_ram_1r1w #(
          .DEPTH      (WORDS),
          .WIDTH      (FILTER_STORED_BITS),
          .MACRO_DEPTH(MACRO_DEPTH)
      ) u_shadow_b (
          .clk          (clk),
          .write_enable (segment_write_enable[filter][segment]),
          .write_address(segment_write_address[segment]),
          .write_data   (segment_write_data[segment]),
          .read_enable  (shadow_read_enable[filter][segment]),
          .read_address (shadow_read_address[segment]),
          .read_data    (shadow_b_read_data[filter][segment])
      );

      for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
        logic [1:0] copy_read_enable;
        word_address_t [1:0] copy_read_address;
        word_t [1:0] copy_read_data;

        for (genvar port = 0; port < 2; port++) begin : g_port
          assign copy_read_enable[port] = probe_enable_s1[filter][2*copy+port];
          assign copy_read_address[port] = probe_word_s1[filter][segment][2*copy+port];
          assign probe_data[filter][segment][2*copy+port] = copy_read_data[port];
        end

        dmsn_ram_2r1w #(
            .DEPTH      (WORDS),
            .WIDTH      (FILTER_STORED_BITS),
            .MACRO_DEPTH(MACRO_DEPTH)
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
  // Probe stage 3: bit select and parity check
  // ==========================================================================

  // A word that fails its parity reads as set, so a probe can only turn into
  // a candidate. The check runs beside the bit select.
  logic valid_s3;
  logic scrub_s3;
  word_address_t scrub_word_s3;
  logic [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0] probe_fail;
  logic [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0] probe_bit;
  segment_flags_t segment_fail;
  logic [FILTERS-1:0][HASHES-1:0][BEAT_BYTES-1:0] probe_bit_s3;
  segment_flags_t segment_fail_s3;
  segment_flags_t written_s3;
  scan_beat_t beat_s3;
  probe_mask_t window_valid_s3;

  always_comb begin
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int hash = 0; hash < HASHES; hash++) begin
        for (int position = 0; position < BEAT_BYTES; position++) begin
          data_t data;
          data = probe_data[filter][hash][position][FILTER_WORD_BITS-1:0];
          probe_fail[filter][hash][position] = ^probe_data[filter][hash][position];
          probe_bit[filter][hash][position] =
              data[probe_offset_s2[filter][hash][position]] || probe_fail[filter][hash][position];
        end
        segment_fail[filter][hash] = (probe_fail[filter][hash] & probe_enable_s2[filter]) != '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3        <= 1'b0;
      scrub_s3        <= 1'b0;
      segment_fail_s3 <= '0;
      written_s3      <= '0;
    end else begin
      valid_s3        <= valid_s2;
      scrub_s3        <= scrub_s2;
      segment_fail_s3 <= segment_fail;
      written_s3      <= written_s2;
    end
  end

  always_ff @(posedge clk) begin
    scrub_word_s3 <= scrub_word_s2;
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

  // A failing word of any enabled probe marks the beat for policing. It is
  // taken from the registered segment flags, away from the hit path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bloom_collector_valid <= 1'b0;
      bloom_collector_fail  <= 1'b0;
    end else begin
      bloom_collector_valid <= valid_s3;
      bloom_collector_fail  <= valid_s3 && !scrub_s3 && (segment_fail_s3 != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      bloom_collector_beat <= beat_s3;
      bloom_collector_hit  <= hit;
    end
  end

  // ==========================================================================
  // Shadow checks
  // ==========================================================================

  logic shadow_scrub_s1;
  word_address_t shadow_word_s1;
  segment_flags_t shadow_fail;
  logic shadow_check_valid;
  word_address_t shadow_check_word;
  segment_flags_t shadow_check_fail;

  always_comb begin
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int segment = 0; segment < HASHES; segment++) begin
        shadow_fail[filter][segment] = (^shadow_a_read_data[filter][segment])
                                    || (^shadow_b_read_data[filter][segment]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_scrub_s1    <= 1'b0;
      shadow_check_valid <= 1'b0;
    end else begin
      shadow_scrub_s1    <= shadow_scrub_read;
      shadow_check_valid <= shadow_scrub_s1;
    end
  end

  always_ff @(posedge clk) begin
    shadow_word_s1    <= scrub_word;
    shadow_check_word <= shadow_word_s1;
    shadow_check_fail <= shadow_fail;
  end

  // ==========================================================================
  // Scrub
  // ==========================================================================

  logic scrub_hard_valid;
  filter_t scrub_hard_filter;
  logic [HASHES-1:0] scrub_hard_segments;
  logic scrub_pass_done;

  dmsn_bloom_scrub #(
      .FILTER_COUNT     (FILTERS),
      .SEGMENTS         (HASHES),
      .WORD_ADDRESS_BITS(WORD_ADDRESS_BITS),
      .SETTLE_CYCLES    (SCRUB_SETTLE)
  ) u_scrub (
      .clk                 (clk),
      .rst_n               (rst_n),
      .scrub_enable        (regs_bloom_scrub_enable),
      .init_done           (bloom_init_done),
      .scrub_active        (scrub_active),
      .scrub_word          (scrub_word),
      .copy_check_valid    (scrub_s3),
      .copy_check_word     (scrub_word_s3),
      .copy_check_fail     (segment_fail_s3),
      .shadow_check_valid  (shadow_check_valid),
      .shadow_check_word   (shadow_check_word),
      .shadow_check_fail   (shadow_check_fail),
      .filter_clearing     (filter_clearing),
      .repair_valid        (repair_valid),
      .repair_filter       (repair_filter),
      .repair_segments     (repair_segments),
      .repair_copy_failed  (repair_copy_failed),
      .repair_ready        (repair_ready),
      .repair_result_valid (repair_result_valid),
      .repair_result_filter(repair_result_filter),
      .repair_result_hard  (repair_result_hard),
      .scrub_hard_valid    (scrub_hard_valid),
      .scrub_hard_filter   (scrub_hard_filter),
      .scrub_hard_segments (scrub_hard_segments),
      .scrub_pass_done     (scrub_pass_done)
  );

  // ==========================================================================
  // Counters, causes and parity errors
  // ==========================================================================

  // Probe failures count once a cycle and skip segments written in the
  // cycle of the read. The log keeps one event a cycle: hard errors first,
  // then repairs, then probe failures.
  segment_flags_t probe_failed;
  logic probe_parity;
  filter_t probe_filter;
  segment_t probe_segment;
  segment_t scrub_hard_segment;
  logic [COUNT_STEP_BITS-1:0] scrub_hard_count;
  parity_event_t parity_event;

  // The stage 3 valid and scrub flags gate the parity flag only, so that the
  // valid flag, which drives about 150 loads, stays off the priority pick of
  // the failing segment. The location is read only with the flag.
  always_comb begin
    probe_filter  = '0;
    probe_segment = '0;
    for (int filter = FILTERS - 1; filter >= 0; filter--) begin
      for (int segment = HASHES - 1; segment >= 0; segment--) begin
        probe_failed[filter][segment] = segment_fail_s3[filter][segment]
            && !written_s3[filter][segment];
        if (probe_failed[filter][segment]) begin
          probe_filter  = filter_t'(filter);
          probe_segment = segment_t'(segment);
        end
      end
    end
    probe_parity = valid_s3 && !scrub_s3 && (probe_failed != '0);
  end

  always_comb begin
    scrub_hard_segment = '0;
    scrub_hard_count   = '0;
    for (int segment = HASHES - 1; segment >= 0; segment--) begin
      if (scrub_hard_segments[segment]) begin
        scrub_hard_segment = segment_t'(segment);
      end
    end
    if (scrub_hard_valid) begin
      for (int segment = 0; segment < HASHES; segment++) begin
        scrub_hard_count += COUNT_STEP_BITS'(scrub_hard_segments[segment]);
      end
    end
  end

  always_comb begin
    parity_event = '0;
    if (write_parity_event.valid && write_parity_event.kind != PARITY_BY_SCRUB) begin
      parity_event = write_parity_event;
    end else if (scrub_hard_valid) begin
      parity_event.valid    = 1'b1;
      parity_event.array    = PARITY_FILTER;
      parity_event.kind     = PARITY_HARD;
      parity_event.location = location_of(scrub_hard_filter, scrub_hard_segment, scrub_word);
    end else if (write_parity_event.valid) begin
      parity_event = write_parity_event;
    end else if (probe_parity) begin
      parity_event.valid    = 1'b1;
      parity_event.array    = PARITY_FILTER;
      parity_event.kind     = PARITY_ON_USE;
      parity_event.location = location_of(probe_filter, probe_segment, '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bloom_counts            <= '0;
      bloom_causes            <= '0;
      bloom_regs_parity_event <= '0;
    end else begin
      bloom_counts                         <= '0;
      bloom_counts[COUNT_PROBE_PARITY]     <= COUNT_STEP_BITS'(probe_parity);
      bloom_counts[COUNT_FILTER_REPAIRS]   <= write_repairs;
      bloom_counts[COUNT_FILTER_HARD]      <= write_hard + scrub_hard_count;
      bloom_counts[COUNT_FILTER_SCRUBS]    <= COUNT_STEP_BITS'(scrub_pass_done);
      bloom_causes                         <= '0;
      bloom_causes[CAUSE_PARITY_CORRECTED] <= (write_repairs != '0);
      bloom_causes[CAUSE_PARITY_HARD]      <= (write_hard != '0) || scrub_hard_valid;
      bloom_regs_parity_event              <= parity_event;
    end
  end

endmodule
