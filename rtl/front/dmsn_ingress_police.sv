// ============================================================================
// dmsn_ingress_police.sv : per-packet policing, refill and fresh groups
// ============================================================================

module dmsn_ingress_police
  import dmsn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input group_mask_t                regs_ingress_police_enable,
    input police_rate_t  [GROUPS-1:0] regs_ingress_police_rate,
    input police_burst_t [GROUPS-1:0] regs_ingress_police_burst,

    // Stage 0: acceptance, the packet's values on every beat
    input  logic          accept_first,
    input  logic          in_packet,
    input  group_mask_t   accept_group_mask,
    output police_mode_e  accept_mode,
    output group_t        accept_group,
    output police_burst_t accept_burst,
    output police_rate_t  accept_rate,

    // Stage 2: refill of the beat's kept bytes
    input  police_rate_t                        rate_s2,
    input  logic          [BEAT_COUNT_BITS-1:0] count_s2,
    output police_level_t                       refill_s2,

    // Stage 3: fresh groups
    input  logic         valid_s3,
    input  logic         first_s3,
    input  logic         assign_s3,
    input  police_mode_e mode_s3,
    input  group_t       group_s3,
    output logic         fresh_s3
);

  // ==========================================================================
  // Stage 0: mode, group, burst and rate
  // ==========================================================================

  group_mask_t   charged;
  group_mask_t   lowest;
  police_mode_e  first_mode;
  group_t        first_group;
  police_burst_t first_burst;
  police_rate_t  first_rate;
  police_mode_e  packet_mode_q;
  group_t        packet_group_q;
  police_burst_t packet_burst_q;
  police_rate_t  packet_rate_q;

  assign charged = accept_group_mask & regs_ingress_police_enable;

  // Lowest group both in the mask and enabled, as a one-hot select
  always_comb begin
    lowest = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (charged[group]) begin
        lowest = group_mask_t'(1) << group;
      end
    end
  end

  always_comb begin
    if (accept_group_mask == '0) begin
      first_mode = POLICE_DROPPED;
    end else if (charged != '0) begin
      first_mode = POLICE_CHARGED;
    end else begin
      first_mode = POLICE_OPEN;
    end
    first_group = '0;
    first_burst = '0;
    first_rate  = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (lowest[group]) begin
        first_group = group_t'(group);
        first_burst = regs_ingress_police_burst[group];
        first_rate  = regs_ingress_police_rate[group];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_first) begin
      packet_mode_q  <= first_mode;
      packet_group_q <= first_group;
      packet_burst_q <= first_burst;
      packet_rate_q  <= first_rate;
    end
  end

  assign accept_mode = in_packet ? packet_mode_q : first_mode;
  assign accept_group = in_packet ? packet_group_q : first_group;
  assign accept_burst = in_packet ? packet_burst_q : first_burst;
  assign accept_rate = in_packet ? packet_rate_q : first_rate;

  // ==========================================================================
  // Stage 2: refill
  // ==========================================================================

  assign refill_s2 = police_level_t'(rate_s2) * police_level_t'(count_s2);

  // ==========================================================================
  // Stage 3: fresh groups
  // ==========================================================================

  // A group is fresh from the rise of its enable bit until a scanned packet
  // is charged to it. The rise is delayed to stage 3, so a packet sees the
  // rises up to its own acceptance, and a diverted segment takes nothing
  // until it is released.
  localparam int RISE_DELAY = 3;

  group_mask_t [RISE_DELAY:0] enable_q;
  group_mask_t                rise_s3;
  group_mask_t                fresh_q;
  group_mask_t                fresh_groups_s3;
  group_mask_t                taken_s3;
  group_mask_t                group_select_s3;
  logic                       packet_fresh_q;
  logic                       fresh_first_s3;
  logic                       charged_s3;

  assign rise_s3 = enable_q[RISE_DELAY-1] & ~enable_q[RISE_DELAY];
  assign fresh_groups_s3 = fresh_q | rise_s3;
  assign group_select_s3 = group_mask_t'(1) << group_s3;
  assign charged_s3 = (mode_s3 == POLICE_CHARGED);
  assign fresh_first_s3 = charged_s3 && ((fresh_groups_s3 & group_select_s3) != '0);
  assign fresh_s3 = first_s3 ? fresh_first_s3 : packet_fresh_q;
  assign taken_s3 = (assign_s3 && first_s3 && charged_s3) ? group_select_s3 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
      fresh_q  <= '0;
    end else begin
      enable_q[0]            <= regs_ingress_police_enable;
      enable_q[RISE_DELAY:1] <= enable_q[RISE_DELAY-1:0];
      fresh_q                <= fresh_groups_s3 & ~taken_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3 && first_s3) begin
      packet_fresh_q <= fresh_first_s3;
    end
  end

endmodule
