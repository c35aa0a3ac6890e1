// ============================================================================
// dmsn_cache_fills_harness.sv : record cache under free lookups and DRAM
// ============================================================================

module dmsn_cache_fills_harness
  import dmsn_pkg::*;
(
    input logic                                       clk,
    input logic     [         1:0]                    lookup_valid,
    input lookup_t  [         1:0]                    lookup,
    input logic                                       invalidate_valid,
    input record_t                                    invalidate_record,
    input logic     [CHANNELS-1:0]                    request_ready,
    input logic     [CHANNELS-1:0]                    beat_valid,
    input fill_id_t [CHANNELS-1:0]                    beat_id,
    input logic     [CHANNELS-1:0]                    beat_error,
    input logic     [CHANNELS-1:0][AXI_DATA_BITS-1:0] beat_data,
    input logic                                       scrub_enable
);

  localparam int BEAT_INDEX_BITS = $clog2(RECORD_BEATS);

  typedef logic [BEAT_INDEX_BITS-1:0] beat_index_t;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic                          cache_init_done;
  logic                          cache_tracker_ready;
  record_lane_t   [         1:0] cache_compare_lane;
  logic                          cache_command_invalidate_ready;
  logic                          cache_command_invalidate_done;
  logic           [CHANNELS-1:0] cache_axi_valid;
  fill_id_t       [CHANNELS-1:0] cache_axi_id;
  record_t        [CHANNELS-1:0] cache_axi_record;
  logic           [CHANNELS-1:0] axi_cache_last;
  counter_steps_t                cache_counts;
  causes_t                       cache_causes;
  parity_event_t                 cache_regs_parity_event;
  cache_retired_t                cache_regs_retired;
  logic                          cache_ingress_fill_pending;

  dmsn_cache u_cache (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .cache_init_done                (cache_init_done),
      .tracker_cache_valid            (lookup_valid),
      .tracker_cache_lookup           (lookup),
      .cache_tracker_ready            (cache_tracker_ready),
      .cache_compare_lane             (cache_compare_lane),
      .command_cache_invalidate_valid (invalidate_valid),
      .command_cache_invalidate_record(invalidate_record),
      .cache_command_invalidate_ready (cache_command_invalidate_ready),
      .cache_command_invalidate_done  (cache_command_invalidate_done),
      .cache_axi_valid                (cache_axi_valid),
      .cache_axi_id                   (cache_axi_id),
      .cache_axi_record               (cache_axi_record),
      .axi_cache_ready                (request_ready),
      .axi_cache_valid                (beat_valid),
      .axi_cache_id                   (beat_id),
      .axi_cache_data                 (beat_data),
      .axi_cache_last                 (axi_cache_last),
      .axi_cache_error                (beat_error),
      .regs_cache_scrub_enable        (scrub_enable),
      .cache_counts                   (cache_counts),
      .cache_causes                   (cache_causes),
      .cache_regs_parity_event        (cache_regs_parity_event),
      .cache_regs_retired             (cache_regs_retired),
      .cache_ingress_fill_pending     (cache_ingress_fill_pending)
  );

  dmsn_cache_fills_formal u_formal (
      .clk             (clk),
      .rst_n           (rst_n),
      .cache_axi_valid (cache_axi_valid),
      .cache_axi_id    (cache_axi_id),
      .cache_axi_record(cache_axi_record),
      .axi_cache_ready (request_ready),
      .axi_cache_valid (beat_valid),
      .axi_cache_id    (beat_id),
      .axi_cache_last  (axi_cache_last)
  );

  // ==========================================================================
  // DRAM: beats of IDs in flight, in any order
  // ==========================================================================

  // Every fill returns RECORD_BEATS beats, and beats of different IDs may
  // interleave. The last flag is counted here rather than left free.
  beat_index_t [CHANNELS-1:0][FILLS-1:0] beat_q;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      axi_cache_last[channel] =
          beat_q[channel][beat_id[channel]] == beat_index_t'(RECORD_BEATS - 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (beat_valid[channel]) begin
          beat_q[channel][beat_id[channel]] <= beat_q[channel][beat_id[channel]] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Contracts
  // ==========================================================================

  // Lane 1 carries a lookup only beside lane 0, and a beat names an ID in
  // flight on its channel. Ready, invalidations, scrub enable, errors and
  // data are free in every cycle.
  always @(posedge clk) begin
    if (rst_n) begin
      assume (!lookup_valid[1] || lookup_valid[0]);
      assume (&u_formal.return_ok);
    end
  end

  // ==========================================================================
  // Invariants of the harness
  // ==========================================================================

  // These terms tie the ghost IDs in flight to the fill tables, so that the
  // reuse property closes by induction. An entry that is valid and not yet
  // issued waits in its channel's request queue exactly once. An issued
  // entry is in the request register or in flight until its last beat. A
  // returned entry that has not started its replay waits in the completion
  // queue exactly once, and the walk and the replay in s1 name started,
  // returned, valid entries, so a fill is released only after its last beat.
  localparam int FILL_SLOTS = CHANNELS * FILLS;
  localparam int SLOT_BITS = $clog2(FILL_SLOTS);
  localparam int REQUEST_POINTER_BITS = $clog2(FILLS);
  localparam logic [1:0] OP_REPLAY = 2'd3;

  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [REQUEST_POINTER_BITS-1:0] request_pointer_t;
  typedef logic [$clog2(FILLS+1)-1:0] fill_count_t;
  typedef logic [$clog2(FILL_SLOTS+1)-1:0] slot_count_t;

  logic [FILL_SLOTS-1:0] slot_valid;
  logic [FILL_SLOTS-1:0] slot_issued;
  logic [FILL_SLOTS-1:0] slot_returned;
  logic [FILL_SLOTS-1:0] slot_started;

  assign slot_valid    = u_cache.fills_valid;
  assign slot_issued   = FILL_SLOTS'(u_cache.u_misses.channel_issued);
  assign slot_returned = FILL_SLOTS'(u_cache.u_misses.channel_returned);
  assign slot_started  = FILL_SLOTS'(u_cache.u_misses.channel_started);

  // Requests, request register, IDs in flight and beat counts per channel
  logic [CHANNELS-1:0] requests_ok;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    localparam int BASE = channel * FILLS;

    logic             [FILLS-1:0] valid;
    logic             [FILLS-1:0] issued;
    logic             [FILLS-1:0] returned;
    logic             [FILLS-1:0] started;
    fill_count_t                  free;
    fill_count_t                  count;
    request_pointer_t             read_pointer;
    request_pointer_t             write_pointer;
    fill_id_t                     stored         [FILLS];
    logic                         register_valid;
    fill_id_t                     register_fill;
    fill_count_t      [FILLS-1:0] queued;
    fill_count_t                  invalid;

    assign valid          = slot_valid[BASE+:FILLS];
    assign issued         = slot_issued[BASE+:FILLS];
    assign returned       = slot_returned[BASE+:FILLS];
    assign started        = slot_started[BASE+:FILLS];
    assign free           = u_cache.u_misses.g_channel[channel].u_fills.fill_free_q;
    assign count          = u_cache.u_misses.g_channel[channel].u_fills.u_requests.count_q;
    assign read_pointer   = u_cache.u_misses.g_channel[channel].u_fills.u_requests.read_pointer_q;
    assign write_pointer  = u_cache.u_misses.g_channel[channel].u_fills.u_requests.write_pointer_q;
    assign stored         = u_cache.u_misses.g_channel[channel].u_fills.u_requests.storage_q;
    assign register_valid = u_cache.u_misses.g_channel[channel].u_fills.request_valid_q;
    assign register_fill  = u_cache.u_misses.g_channel[channel].u_fills.request_fill_q;

    always_comb begin
      queued  = '0;
      invalid = '0;
      for (int item = 0; item < FILLS; item++) begin
        if (fill_count_t'(item) < count) begin
          queued[stored[read_pointer+request_pointer_t'(item)]] += 1'b1;
        end
      end
      for (int fill = 0; fill < FILLS; fill++) begin
        invalid += fill_count_t'(!valid[fill]);
      end
      requests_ok[channel] = (free == invalid) && (count <= fill_count_t'(FILLS))
          && (write_pointer == read_pointer + request_pointer_t'(count));
      for (int fill = 0; fill < FILLS; fill++) begin
        logic held;
        held = register_valid && register_fill == fill_id_t'(fill);
        requests_ok[channel] = requests_ok[channel]
            && (queued[fill] == fill_count_t'(valid[fill] && !issued[fill]))
            && (u_formal.outstanding_q[channel][fill]
                == (valid[fill] && issued[fill] && !returned[fill] && !held))
            && (!held || (valid[fill] && issued[fill] && !returned[fill]))
            && (u_formal.outstanding_q[channel][fill]
                || beat_q[channel][fill] == beat_index_t'(0))
            && (!(valid[fill] && returned[fill]) || issued[fill])
            && (!(valid[fill] && started[fill]) || returned[fill]);
      end
    end
  end

  // Completions and the replay walk
  logic                         completions_ok;
  logic                         walk_ok;
  logic                         replay_ok;
  slot_count_t                  completion_count;
  slot_t                        completion_read;
  slot_t                        completion_write;
  slot_t                        completion_stored [FILL_SLOTS];
  slot_count_t [FILL_SLOTS-1:0] completion_queued;
  logic                         walking;
  slot_t                        walk_fill;
  logic                         replay_s1;
  slot_t                        replay_fill;

  assign completion_count  = u_cache.u_misses.u_completions.count_q;
  assign completion_read   = u_cache.u_misses.u_completions.read_pointer_q;
  assign completion_write  = u_cache.u_misses.u_completions.write_pointer_q;
  assign completion_stored = u_cache.u_misses.u_completions.storage_q;
  assign walking           = u_cache.u_misses.u_waits.walking_q;
  assign walk_fill         = u_cache.u_misses.u_waits.walk_fill_q;
  assign replay_s1         = 2'(u_cache.s1_op_q) == OP_REPLAY;
  assign replay_fill       = u_cache.s1_fill_q;

  always_comb begin
    completion_queued = '0;
    for (int item = 0; item < FILL_SLOTS; item++) begin
      if (slot_count_t'(item) < completion_count) begin
        completion_queued[completion_stored[completion_read+slot_t'(item)]] += 1'b1;
      end
    end
    completions_ok = (completion_count <= slot_count_t'(FILL_SLOTS))
        && (completion_write == completion_read + slot_t'(completion_count));
    for (int slot = 0; slot < FILL_SLOTS; slot++) begin
      completions_ok = completions_ok && (completion_queued[slot]
          == slot_count_t'(slot_valid[slot] && slot_returned[slot] && !slot_started[slot]));
    end
    walk_ok = !walking || (slot_valid[walk_fill] && slot_started[walk_fill]);
    replay_ok = !replay_s1 || (slot_valid[replay_fill] && slot_started[replay_fill]
                               && !(u_cache.s1_last_q && walking && walk_fill == replay_fill));
  end

  always_comb begin
    if (rst_n) begin
      cache_invariant_requests : assert (&requests_ok);
      cache_invariant_completions : assert (completions_ok);
      cache_invariant_walk : assert (walk_ok);
      cache_invariant_replay : assert (replay_ok);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  logic [CHANNELS-1:0] issue;
  logic [CHANNELS-1:0] reused;
  logic [CHANNELS-1:0] issued_q;
  logic [CHANNELS-1:0] ended_q;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      issue[channel] = cache_axi_valid[channel] && request_ready[channel];
      reused[channel] = issue[channel] && cache_axi_id[channel] == '0 && issued_q[channel]
                     && ended_q[channel];
    end
  end

  // ID 0 of each channel: issued once, and its last beat returned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
      ended_q  <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (issue[channel] && cache_axi_id[channel] == '0) begin
          issued_q[channel] <= 1'b1;
        end
        if (beat_valid[channel] && axi_cache_last[channel] && beat_id[channel] == '0) begin
          ended_q[channel] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover_issue_channel_1 : cover (issue[CHANNELS-1]);
      cover_issue_both : cover (issue == '1);
      cover_id_reused : cover (reused[CHANNELS-1]);
      cover_all_in_flight : cover (u_formal.outstanding_q[0] == '1);
      cover_out_of_order :
      cover (beat_valid[0] && axi_cache_last[0] && beat_id[0] != '0
                                  && u_formal.outstanding_q[0][0]);
    end
  end

endmodule
