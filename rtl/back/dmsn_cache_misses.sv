// ============================================================================
// dmsn_cache_misses.sv : miss allocation, fill tables, wait lists and replay
// ============================================================================

module dmsn_cache_misses
  import dmsn_pkg::*;
  import dmsn_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stage s1
    input logic             replay_s1,
    input logic             invalidate_s1,
    input lookup_t    [1:0] s1_lookup_q,
    input fill_slot_t       s1_fill_q,
    input logic             s1_first_q,
    input logic             s1_last_q,
    input logic             s1_reentry_q,
    input logic             s1_retry_q,
    input channel_t   [1:0] lane_channel,
    input logic       [1:0] lane_miss,

    // Tag probe and install
    input  logic         [1:0]                 hit,
    input  set_t         [1:0]                 probe_set,
    input  logic         [1:0][CACHE_WAYS-1:0] set_valid,
    input  logic         [1:0][CACHE_WAYS-1:0] set_retired,
    input  logic         [1:0][CACHE_WAYS-1:0] way_dead,
    input  lru_t                               lru_q         [CACHE_SETS],
    output logic                               install,
    output lru_t                               lru_set,
    output way_t                               install_way,
    output record_data_t                       landing_record,

    // Arbitration
    input  logic                              replay_take,
    input  logic                              reentry_take,
    input  channel_t                          reentry_channel,
    output fill_count_t [       CHANNELS-1:0] fill_free,
    output park_count_t [       CHANNELS-1:0] park_count,
    output lookup_t     [       CHANNELS-1:0] park_head,
    output logic        [WAIT_COUNT_BITS-1:0] wait_free,
    output logic        [          WAITS-1:0] wait_valid,
    output logic                              walking,
    output logic                              completion_valid,
    output logic                              replay_start,
    output fill_slot_t                        replay_fill,
    output channel_t                          replay_channel,
    output lookup_t                           replay_lookup,
    output logic                              replay_last,
    output logic                              replay_error,

    // Lane outcomes and probe nets
    output logic        [           1:0]      lane_alloc,
    output logic        [           1:0]      lane_merge,
    output logic        [           1:0]      lane_park,
    output logic        [           1:0]      lane_join,
    output wait_t       [           1:0]      lane_wait,
    output logic        [           1:0]      merge_start,
    output logic        [  CHANNELS-1:0]      complete,
    output fill_count_t [  CHANNELS-1:0]      fills_in_flight,
    output park_count_t [  CHANNELS-1:0]      parked_count,
    output logic        [  CHANNELS-1:0][1:0] park_pushes,
    output logic        [FILL_SLOTS-1:0]      fills_valid,
    output logic        [FILL_SLOTS-1:0]      fills_stale,

    // Queued requests and completions
    output fill_count_t [            CHANNELS-1:0] request_count,
    output logic        [$clog2(FILL_SLOTS+1)-1:0] completion_count,

    // Fills, one request and one return port per channel
    output logic     [CHANNELS-1:0]                    cache_axi_valid,
    output fill_id_t [CHANNELS-1:0]                    cache_axi_id,
    output record_t  [CHANNELS-1:0]                    cache_axi_record,
    input  logic     [CHANNELS-1:0]                    axi_cache_ready,
    input  logic     [CHANNELS-1:0]                    axi_cache_valid,
    input  fill_id_t [CHANNELS-1:0]                    axi_cache_id,
    input  logic     [CHANNELS-1:0][AXI_DATA_BITS-1:0] axi_cache_data,
    input  logic     [CHANNELS-1:0]                    axi_cache_last,
    input  logic     [CHANNELS-1:0]                    axi_cache_error
);

  fill_id_t                                        replay_id;
  channel_t                                        s1_channel;
  fill_id_t                                        s1_id;
  wait_t                                           replay_entry;
  fill_slot_t                                      completion_fill;
  logic       [CHANNELS-1:0][      1:0][FILLS-1:0] channel_match;
  logic       [         1:0][FILLS-1:0]            lane_match;
  fill_id_t   [         1:0]                       merge_fill;
  fill_id_t   [CHANNELS-1:0]                       first_free;
  fill_id_t   [CHANNELS-1:0]                       last_free;
  logic       [CHANNELS-1:0]                       park_busy;
  logic                                            same_channel;
  logic                                            lane1_follows;
  logic                                            lane1_free;
  fill_id_t   [         1:0]                       lane_fill;
  fill_slot_t [         1:0]                       lane_slot;

  assign replay_id = replay_fill[FILL_BITS-1:0];
  assign s1_id = s1_fill_q[FILL_BITS-1:0];

  if (CHANNELS > 1) begin : g_slot_channel
    assign replay_channel = replay_fill[FILL_SLOT_BITS-1:FILL_BITS];
    assign s1_channel = s1_fill_q[FILL_SLOT_BITS-1:FILL_BITS];
  end else begin : g_slot_one_channel
    assign replay_channel = '0;
    assign s1_channel = '0;
  end

  // ==========================================================================
  // s1: miss compare, allocation and parking
  // ==========================================================================

  // Both channels compare every lane, and the lane's channel bit selects
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_match[lane] = channel_match[lane_channel[lane]][lane];
      merge_fill[lane] = '0;
      for (int fill = 0; fill < FILLS; fill++) begin
        if (lane_match[lane][fill]) begin
          merge_fill[lane] = fill_id_t'(fill);
        end
      end
      lane_merge[lane] = lane_miss[lane] && (lane_match[lane] != '0);
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      park_busy[channel] = (park_count[channel] != '0);
    end
  end

  // A miss without a fill to join allocates when its channel has a free
  // entry and nobody parked ahead of it. Re-entries and retries may always
  // allocate. Lane 1 joins lane 0's fill, or parks behind it, when both
  // miss on one record.
  assign same_channel = (lane_channel[0] == lane_channel[1]);
  assign lane1_follows = lane_miss[0] && lane_miss[1]
                      && (s1_lookup_q[0].record == s1_lookup_q[1].record);
  assign lane1_free = (same_channel && lane_alloc[0]) ? (fill_free[lane_channel[1]] > 1)
                                                      : (fill_free[lane_channel[1]] != '0);

  assign lane_alloc[0] = lane_miss[0] && !lane_merge[0] && (fill_free[lane_channel[0]] != '0)
                      && (s1_reentry_q || s1_retry_q || !park_busy[lane_channel[0]]);
  assign lane_park[0] = lane_miss[0] && !lane_merge[0] && !lane_alloc[0];
  assign lane_alloc[1] = lane_miss[1] && !lane_merge[1] && !lane1_follows && lane1_free
                      && !park_busy[lane_channel[1]] && !(lane_park[0] && same_channel);
  assign lane_park[1] = lane1_follows ? lane_park[0]
                                      : lane_miss[1] && !lane_merge[1] && !lane_alloc[1];
  assign lane_join = lane_miss & ~lane_park;

  always_comb begin
    lane_fill[0] = lane_merge[0] ? merge_fill[0] : first_free[lane_channel[0]];
    if (lane1_follows) begin
      lane_fill[1] = lane_fill[0];
    end else if (lane_merge[1]) begin
      lane_fill[1] = merge_fill[1];
    end else if (lane_alloc[0] && same_channel) begin
      lane_fill[1] = last_free[lane_channel[1]];
    end else begin
      lane_fill[1] = first_free[lane_channel[1]];
    end
    for (int lane = 0; lane < 2; lane++) begin
      lane_slot[lane] = slot_of(lane_channel[lane], lane_fill[lane]);
    end
  end

  // A lane that merges onto the fill whose replay starts in this cycle
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      merge_start[lane] = replay_start && lane_miss[lane]
                       && lane_channel[lane] == replay_channel
                       && lane_match[lane][replay_id];
    end
  end

  // ==========================================================================
  // Waiting lookups and the replay walk
  // ==========================================================================

  dmsn_cache_waits #(
      .WAITS(WAITS),
      .FILL_SLOTS(FILL_SLOTS)
  ) u_waits (
      .clk           (clk),
      .rst_n         (rst_n),
      .wait_free     (wait_free),
      .lane_join     (lane_join),
      .lane_alloc    (lane_alloc),
      .lane_fill     (lane_slot),
      .lane_lookup   (s1_lookup_q),
      .lane_wait     (lane_wait),
      .replay_take   (replay_take),
      .completed_fill(completion_fill),
      .merge_start   (merge_start),
      .walking       (walking),
      .replay_start  (replay_start),
      .replay_fill   (replay_fill),
      .replay_entry  (replay_entry),
      .replay_lookup (replay_lookup),
      .replay_last   (replay_last),
      .wait_valid    (wait_valid)
  );

  // ==========================================================================
  // Fill tables, wait lists and completions per channel
  // ==========================================================================

  fill_id_t   [CHANNELS-1:0]                                         complete_fill;
  fill_slot_t [CHANNELS-1:0]                                         complete_slot;
  logic       [CHANNELS-1:0][     KEPT_BEATS-1:0][AXI_DATA_BITS-1:0] channel_landing;
  logic       [CHANNELS-1:0][          FILLS-1:0]                    channel_valid;
  logic       [CHANNELS-1:0][          FILLS-1:0]                    channel_issued;
  logic       [CHANNELS-1:0][          FILLS-1:0]                    channel_returned;
  logic       [CHANNELS-1:0][          FILLS-1:0]                    channel_started;
  logic       [CHANNELS-1:0][          FILLS-1:0]                    channel_stale;
  logic       [CHANNELS-1:0][          FILLS-1:0]                    channel_error;
  logic       [CHANNELS-1:0][                1:0]                    park_push;
  logic       [CHANNELS-1:0]                                         park_pop;
  logic       [CHANNELS-1:0]                                         park_valid;
  logic       [         1:0][$bits(lookup_t)-1:0]                    park_data;


  assign park_data[0] = s1_lookup_q[0];
  assign park_data[1] = s1_lookup_q[1];

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    localparam channel_t CHANNEL = channel_t'(channel);

    logic     [1:0] alloc;
    fill_id_t [1:0] alloc_fill;

    always_comb begin
      for (int lane = 0; lane < 2; lane++) begin
        alloc[lane] = lane_alloc[lane] && lane_channel[lane] == CHANNEL;
        alloc_fill[lane] = lane_fill[lane];
        park_push[channel][lane] = lane_park[lane] && lane_channel[lane] == CHANNEL;
      end
    end

    dmsn_cache_fills u_fills (
        .clk              (clk),
        .rst_n            (rst_n),
        .lane_record      ({s1_lookup_q[1].record, s1_lookup_q[0].record}),
        .lane_match       (channel_match[channel]),
        .first_free       (first_free[channel]),
        .last_free        (last_free[channel]),
        .free_count       (fill_free[channel]),
        .alloc            (alloc),
        .alloc_fill       (alloc_fill),
        .invalidate       (invalidate_s1 && lane_channel[0] == CHANNEL),
        .invalidate_record(s1_lookup_q[0].record),
        .replay_read      (replay_take && replay_channel == CHANNEL),
        .replay_start     (replay_start && replay_channel == CHANNEL),
        .replay_fill      (replay_id),
        .landing_data     (channel_landing[channel]),
        .release_entry    (replay_s1 && s1_last_q && s1_channel == CHANNEL),
        .release_fill     (s1_id),
        .fill_valid       (channel_valid[channel]),
        .fill_issued      (channel_issued[channel]),
        .fill_returned    (channel_returned[channel]),
        .fill_started     (channel_started[channel]),
        .fill_stale       (channel_stale[channel]),
        .fill_error       (channel_error[channel]),
        .request_count    (request_count[channel]),
        .complete         (complete[channel]),
        .complete_fill    (complete_fill[channel]),
        .cache_axi_valid  (cache_axi_valid[channel]),
        .cache_axi_id     (cache_axi_id[channel]),
        .cache_axi_record (cache_axi_record[channel]),
        .axi_cache_ready  (axi_cache_ready[channel]),
        .axi_cache_valid  (axi_cache_valid[channel]),
        .axi_cache_id     (axi_cache_id[channel]),
        .axi_cache_data   (axi_cache_data[channel]),
        .axi_cache_last   (axi_cache_last[channel]),
        .axi_cache_error  (axi_cache_error[channel])
    );

    // Lookups parked for a fill entry, in arrival order
    assign park_pop[channel] = reentry_take && reentry_channel == CHANNEL;

    dmsn_fifo_dual #(
        .WIDTH($bits(lookup_t)),
        .DEPTH(CHANNEL_WAITS)
    ) u_parked (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (park_push[channel]),
        .push_data(park_data),
        .pop      (park_pop[channel]),
        .pop_valid(park_valid[channel]),
        .pop_data (park_head[channel]),
        .count    (park_count[channel])
    );

    assign complete_slot[channel] = slot_of(CHANNEL, complete_fill[channel]);
    assign fills_in_flight[channel] = fill_count_t'(FILLS) - fill_free[channel];
    assign parked_count[channel] = park_count[channel];
    assign park_pushes[channel] = 2'(park_push[channel][0]) + 2'(park_push[channel][1]);
    assign fills_valid[channel*FILLS+:FILLS] = channel_valid[channel];
    assign fills_stale[channel*FILLS+:FILLS] = channel_stale[channel];
  end

  // Completed fills of both channels queue for the one replay port, channel
  // 0 first when both complete in one cycle
  logic       [1:0] completion_push;
  fill_slot_t [1:0] completion_data;

  always_comb begin
    completion_push = '0;
    completion_data = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      completion_push[channel] = complete[channel];
      completion_data[channel] = complete_slot[channel];
    end
  end

  dmsn_fifo_dual #(
      .WIDTH(FILL_SLOT_BITS),
      .DEPTH(FILL_SLOTS)
  ) u_completions (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (completion_push),
      .push_data(completion_data),
      .pop      (replay_start),
      .pop_valid(completion_valid),
      .pop_data (completion_fill),
      .count    (completion_count)
  );

  // ==========================================================================
  // s1: replay, install and invalidation
  // ==========================================================================

  logic                                     replay_stale;
  logic [CACHE_WAYS-1:0]                    valid_set;
  logic [CACHE_WAYS-1:0]                    usable_set;
  logic [KEPT_BEATS-1:0][AXI_DATA_BITS-1:0] landing_data;

  assign replay_stale = channel_stale[s1_channel][s1_id];
  assign replay_error = channel_error[s1_channel][s1_id];

  // Another fill for the record may have installed it already, so install
  // only when the probe misses. A set with every way retired takes nothing.
  assign usable_set = ~set_retired[0];
  assign install = replay_s1 && s1_first_q && !replay_stale && !replay_error && !hit[0]
                && (usable_set != '0);

  // A way that fails parity is free for the install, and a retired way is
  // never chosen
  assign lru_set = lru_q[probe_set[0]];
  assign valid_set = set_valid[0] & ~way_dead[0];

  always_comb begin
    install_way = lru_victim(lru_set);
    if (!usable_set[install_way]) begin
      for (int way = CACHE_WAYS - 1; way >= 0; way--) begin
        if (usable_set[way]) begin
          install_way = way_t'(way);
        end
      end
    end
    for (int way = CACHE_WAYS - 1; way >= 0; way--) begin
      if (!valid_set[way] && usable_set[way]) begin
        install_way = way_t'(way);
      end
    end
  end

  assign landing_data   = channel_landing[s1_channel];
  assign landing_record = record_data_t'(landing_data);

  // The install reads lane 0 of the tag probe alone
  wire probe_unused;
  assign probe_unused = ^{probe_set[1], set_valid[1], set_retired[1], way_dead[1]};

endmodule
