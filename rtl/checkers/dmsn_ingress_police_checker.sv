// ============================================================================
// dmsn_ingress_police_checker.sv : per-packet policing assertions and covers
// ============================================================================

module dmsn_ingress_police_checker
  import dmsn_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                accept_first,
    input group_mask_t                         in_group_mask,
    input group_mask_t                         regs_ingress_police_enable,
    input police_rate_t  [         GROUPS-1:0] regs_ingress_police_rate,
    input police_burst_t [         GROUPS-1:0] regs_ingress_police_burst,
    input logic                                valid_s1,
    input logic                                first_s1,
    input police_mode_e                        mode_s1,
    input group_t                              group_s1,
    input police_burst_t                       burst_s1,
    input police_rate_t                        rate_s1,
    input logic                                valid_s3,
    input police_rate_t                        rate_s3,
    input logic          [BEAT_COUNT_BITS-1:0] count_s3,
    input police_level_t                       refill_s3,
    input logic                                ingress_window_valid,
    input logic                                ingress_window_first,
    input logic          [BEAT_COUNT_BITS-1:0] ingress_window_count,
    input beat_police_t                        ingress_window_police
);

  // Expected policing of a first beat accepted in this cycle
  police_mode_e  expected_mode;
  group_t        expected_group;
  police_burst_t expected_burst;
  police_rate_t  expected_rate;

  always_comb begin
    group_mask_t charged;
    charged        = in_group_mask & regs_ingress_police_enable;
    expected_mode  = POLICE_OPEN;
    expected_group = '0;
    expected_burst = '0;
    expected_rate  = '0;
    if (in_group_mask == '0) begin
      expected_mode = POLICE_DROPPED;
    end else if (charged != '0) begin
      expected_mode = POLICE_CHARGED;
      for (int group = GROUPS - 1; group >= 0; group--) begin
        if (charged[group]) begin
          expected_group = group_t'(group);
        end
      end
      expected_burst = regs_ingress_police_burst[expected_group];
      expected_rate  = regs_ingress_police_rate[expected_group];
    end
  end

  // The configuration of the acceptance cycle decides, not that of stage 1
  police_sampled_at_acceptance :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept_first |=> valid_s1 && first_s1 && mode_s1 == $past(
      expected_mode
  ) && group_s1 == $past(
      expected_group
  ) && burst_s1 == $past(
      expected_burst
  ) && rate_s1 == $past(
      expected_rate
  ));

  refill_is_rate_times_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s3 |-> refill_s3 == police_level_t'(rate_s3) * police_level_t'(count_s3));

  // Only a charged packet carries a group, a burst, a refill or fresh
  uncharged_fields_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_window_valid && ingress_window_police.mode != POLICE_CHARGED
    |-> ingress_window_police.group == '0 && ingress_window_police.burst == '0
        && ingress_window_police.refill == '0 && !ingress_window_police.fresh);

  refill_zero_without_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_window_valid && ingress_window_count == '0 |-> ingress_window_police.refill == '0);

  mode_defined :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_window_valid |-> ingress_window_police.mode != police_mode_e'(2'd3));

  // Every beat of a packet repeats the first beat's fields, the refill aside
  beat_police_t packet_police_q;

  always_ff @(posedge clk) begin
    if (ingress_window_valid && ingress_window_first) begin
      packet_police_q <= ingress_window_police;
    end
  end

  police_constant_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_window_valid && !ingress_window_first
    |-> ingress_window_police.mode == packet_police_q.mode
        && ingress_window_police.group == packet_police_q.group
        && ingress_window_police.fresh == packet_police_q.fresh
        && ingress_window_police.burst == packet_police_q.burst);

  // Fresh groups modelled at the output: an enable rise of the acceptance
  // cycle, four cycles back, makes a group fresh until a scanned packet is
  // charged to it
  localparam int OUTPUT_DELAY = 4;

  group_mask_t [OUTPUT_DELAY:0] enable_history_q;
  group_mask_t                  fresh_model_q;
  group_mask_t                  fresh_model;
  group_mask_t                  taken;
  logic                         charged_first;

  assign fresh_model = fresh_model_q
                     | (enable_history_q[OUTPUT_DELAY-1] & ~enable_history_q[OUTPUT_DELAY]);
  assign charged_first = ingress_window_valid && ingress_window_first
                      && ingress_window_police.mode == POLICE_CHARGED;
  assign taken = charged_first ? (group_mask_t'(1) << ingress_window_police.group) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_history_q <= '0;
      fresh_model_q    <= '0;
    end else begin
      enable_history_q[0]              <= regs_ingress_police_enable;
      enable_history_q[OUTPUT_DELAY:1] <= enable_history_q[OUTPUT_DELAY-1:0];
      fresh_model_q                    <= fresh_model & ~taken;
    end
  end

  fresh_follows_enable_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
    charged_first |-> ingress_window_police.fresh == fresh_model[ingress_window_police.group]);

  cover_fresh_packet :
  cover property (@(posedge clk) disable iff (!rst_n) charged_first && ingress_window_police.fresh);

  cover_charged_after_fresh :
  cover property (@(posedge clk) disable iff (!rst_n)
    charged_first && !ingress_window_police.fresh);

  cover_dropped_packet :
  cover property (@(posedge clk) disable iff (!rst_n)
    ingress_window_valid && ingress_window_police.mode == POLICE_DROPPED);

  cover_open_packet :
  cover property (@(posedge clk) disable iff (!rst_n)
    ingress_window_valid && ingress_window_police.mode == POLICE_OPEN);

endmodule

bind dmsn_ingress dmsn_ingress_police_checker u_ingress_police_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .accept_first              (accept_first),
    .in_group_mask             (in_user.group_mask),
    .regs_ingress_police_enable(regs_ingress_police_enable),
    .regs_ingress_police_rate  (regs_ingress_police_rate),
    .regs_ingress_police_burst (regs_ingress_police_burst),
    .valid_s1                  (valid_s1),
    .first_s1                  (beat_s1.first),
    .mode_s1                   (beat_s1.police.mode),
    .group_s1                  (beat_s1.police.group),
    .burst_s1                  (beat_s1.police.burst),
    .rate_s1                   (beat_s1.police.rate),
    .valid_s3                  (valid_s3),
    .rate_s3                   (beat_s3.police.rate),
    .count_s3                  (beat_s3.count),
    .refill_s3                 (refill_s3),
    .ingress_window_valid      (ingress_window_valid),
    .ingress_window_first      (ingress_window_beat.meta.first),
    .ingress_window_count      (ingress_window_beat.meta.count),
    .ingress_window_police     (ingress_window_beat.meta.police)
);
