// ============================================================================
// dmsn_cache_fills.sv : fill table, requests and landing buffer of a channel
// ============================================================================

module dmsn_cache_fills
  import dmsn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Miss compare of both s1 lanes
    input  record_t [1:0]            lane_record,
    output logic    [1:0][FILLS-1:0] lane_match,

    // Free entries and allocation
    output fill_id_t                       first_free,
    output fill_id_t                       last_free,
    output logic     [$clog2(FILLS+1)-1:0] free_count,
    input  logic     [                1:0] alloc,
    input  fill_id_t [                1:0] alloc_fill,

    // Invalidation in s1
    input logic    invalidate,
    input record_t invalidate_record,

    // Replay and release
    input  logic                                                                replay_read,
    input  logic                                                                replay_start,
    input  fill_id_t                                                            replay_fill,
    output logic     [RECORD_KEPT_BYTES*8/AXI_DATA_BITS-1:0][AXI_DATA_BITS-1:0] landing_data,
    input  logic                                                                release_entry,
    input  fill_id_t                                                            release_fill,

    // Entry state
    output logic [FILLS-1:0] fill_valid,
    output logic [FILLS-1:0] fill_issued,
    output logic [FILLS-1:0] fill_returned,
    output logic [FILLS-1:0] fill_started,
    output logic [FILLS-1:0] fill_stale,
    output logic [FILLS-1:0] fill_error,

    // Requests not yet in the request register
    output logic [$clog2(FILLS+1)-1:0] request_count,

    // Last beat of a fill
    output logic     complete,
    output fill_id_t complete_fill,

    // AXI read port
    output logic                         cache_axi_valid,
    output fill_id_t                     cache_axi_id,
    output record_t                      cache_axi_record,
    input  logic                         axi_cache_ready,
    input  logic                         axi_cache_valid,
    input  fill_id_t                     axi_cache_id,
    input  logic     [AXI_DATA_BITS-1:0] axi_cache_data,
    input  logic                         axi_cache_last,
    input  logic                         axi_cache_error
);

  localparam int KEPT_BEATS = RECORD_KEPT_BYTES * 8 / AXI_DATA_BITS;
  localparam int RECORD_BEAT_BITS = $clog2(RECORD_BEATS);
  localparam logic [RECORD_BEAT_BITS-1:0] KEPT_LIMIT = RECORD_BEAT_BITS'(KEPT_BEATS);
  localparam int FILL_COUNT_BITS = $clog2(FILLS + 1);

  // ==========================================================================
  // Entries
  // ==========================================================================

  logic     [           FILLS-1:0] fill_valid_q;
  logic     [           FILLS-1:0] fill_issued_q;
  logic     [           FILLS-1:0] fill_returned_q;
  logic     [           FILLS-1:0] fill_started_q;
  logic     [           FILLS-1:0] fill_stale_q;
  logic     [           FILLS-1:0] fill_error_q;
  record_t                         fill_record_q   [FILLS];
  logic     [RECORD_BEAT_BITS-1:0] fill_beat_q     [FILLS];
  logic     [ FILL_COUNT_BITS-1:0] fill_free_q;

  logic                            request_load;
  logic                            request_pop;
  fill_id_t                        request_next;

  assign fill_valid    = fill_valid_q;
  assign fill_issued   = fill_issued_q;
  assign fill_returned = fill_returned_q;
  assign fill_started  = fill_started_q;
  assign fill_stale    = fill_stale_q;
  assign fill_error    = fill_error_q;
  assign free_count    = fill_free_q;

  assign complete      = axi_cache_valid && axi_cache_last;
  assign complete_fill = axi_cache_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q    <= '0;
      fill_issued_q   <= '0;
      fill_returned_q <= '0;
      fill_started_q  <= '0;
      fill_free_q     <= FILL_COUNT_BITS'(FILLS);
      for (int fill = 0; fill < FILLS; fill++) begin
        fill_beat_q[fill] <= '0;
      end
    end else begin
      fill_free_q <= fill_free_q - FILL_COUNT_BITS'(alloc[0]) - FILL_COUNT_BITS'(alloc[1])
                   + FILL_COUNT_BITS'(release_entry);
      for (int lane = 0; lane < 2; lane++) begin
        if (alloc[lane]) begin
          fill_valid_q[alloc_fill[lane]]    <= 1'b1;
          fill_issued_q[alloc_fill[lane]]   <= 1'b0;
          fill_returned_q[alloc_fill[lane]] <= 1'b0;
          fill_started_q[alloc_fill[lane]]  <= 1'b0;
        end
      end
      if (release_entry) begin
        fill_valid_q[release_fill] <= 1'b0;
      end
      if (request_pop) begin
        fill_issued_q[request_next] <= 1'b1;
      end
      if (axi_cache_valid) begin
        fill_beat_q[axi_cache_id] <= axi_cache_last ? '0 : fill_beat_q[axi_cache_id] + 1'b1;
      end
      if (complete) begin
        fill_returned_q[axi_cache_id] <= 1'b1;
      end
      if (replay_start) begin
        fill_started_q[replay_fill] <= 1'b1;
      end
    end
  end

  // Stale and error marks live as long as the entry and are set anew at
  // allocation, so they need no reset. A started fill can still turn stale,
  // which stops its install a cycle later.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (alloc[lane]) begin
        fill_record_q[alloc_fill[lane]] <= lane_record[lane];
        fill_stale_q[alloc_fill[lane]]  <= 1'b0;
        fill_error_q[alloc_fill[lane]]  <= 1'b0;
      end
    end
    if (invalidate) begin
      for (int fill = 0; fill < FILLS; fill++) begin
        if (fill_valid_q[fill] && fill_record_q[fill] == invalidate_record) begin
          fill_stale_q[fill] <= 1'b1;
        end
      end
    end
    if (axi_cache_valid && axi_cache_error) begin
      fill_error_q[axi_cache_id] <= 1'b1;
    end
  end

  // ==========================================================================
  // Miss compare and free entries
  // ==========================================================================

  // A fill takes merges until its replay is taken for install. One that has
  // seen an error beat takes none, so that a later lookup reads DRAM afresh.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int fill = 0; fill < FILLS; fill++) begin
        lane_match[lane][fill] = fill_valid_q[fill] && !fill_stale_q[fill]
                              && !fill_started_q[fill] && !fill_error_q[fill]
                              && (fill_record_q[fill] == lane_record[lane]);
      end
    end
  end

  always_comb begin
    first_free = '0;
    last_free  = '0;
    for (int fill = FILLS - 1; fill >= 0; fill--) begin
      if (!fill_valid_q[fill]) begin
        first_free = fill_id_t'(fill);
      end
    end
    for (int fill = 0; fill < FILLS; fill++) begin
      if (!fill_valid_q[fill]) begin
        last_free = fill_id_t'(fill);
      end
    end
  end

  // ==========================================================================
  // Requests in allocation order
  // ==========================================================================

  logic     request_any;
  logic     request_valid_q;
  fill_id_t request_fill_q;
  record_t  request_record_q;

  assign request_load = !request_valid_q || axi_cache_ready;
  assign request_pop  = request_load && request_any;

  dmsn_fifo_dual #(
      .WIDTH($bits(fill_id_t)),
      .DEPTH(FILLS)
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (alloc),
      .push_data(alloc_fill),
      .pop      (request_pop),
      .pop_valid(request_any),
      .pop_data (request_next),
      .count    (request_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (request_load) begin
      request_valid_q <= request_any;
    end
  end

  always_ff @(posedge clk) begin
    if (request_pop) begin
      request_fill_q   <= request_next;
      request_record_q <= fill_record_q[request_next];
    end
  end

  assign cache_axi_valid  = request_valid_q;
  assign cache_axi_id     = request_fill_q;
  assign cache_axi_record = request_record_q;

  // ==========================================================================
  // Landing buffer: one slot per fill, one bank per kept beat
  // ==========================================================================

  logic beat_kept;

  assign beat_kept = axi_cache_valid && (fill_beat_q[axi_cache_id] < KEPT_LIMIT);

  for (genvar beat = 0; beat < KEPT_BEATS; beat++) begin : g_landing
    localparam logic [RECORD_BEAT_BITS-1:0] BEAT_INDEX = RECORD_BEAT_BITS'(beat);
    dmsn_ram_1r1w #(
        .DEPTH(FILLS),
        .WIDTH(AXI_DATA_BITS)
    ) u_landing (
        .clk          (clk),
        .write_enable (beat_kept && fill_beat_q[axi_cache_id] == BEAT_INDEX),
        .write_address(axi_cache_id),
        .write_data   (axi_cache_data),
        .read_enable  (replay_read),
        .read_address (replay_fill),
        .read_data    (landing_data[beat])
    );
  end

endmodule
