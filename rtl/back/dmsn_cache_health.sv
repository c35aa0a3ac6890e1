// ============================================================================
// dmsn_cache_health.sv : suspect and retired ways of the record cache
// ============================================================================

module dmsn_cache_health
  import dmsn_pkg::*;
(
    input logic clk,

    // Sweep after reset
    input logic                          sweep_active,
    input logic [$clog2(CACHE_SETS)-1:0] sweep_set,

    // Retired ways of the probed sets and of the scrub pointer's line
    input  logic [                   1:0][$clog2(CACHE_SETS)-1:0] probe_set,
    output logic [                   1:0][        CACHE_WAYS-1:0] probe_retired,
    input  logic [$clog2(CACHE_SETS)-1:0]                         scrub_set,
    input  logic [$clog2(CACHE_WAYS)-1:0]                         scrub_way,
    output logic                                                  scrub_retired,

    // Data checks of lookup hits
    input  logic [1:0]                         lane_checked,
    input  logic [1:0]                         lane_bad,
    input  logic [1:0][$clog2(CACHE_SETS)-1:0] checked_set,
    input  logic [1:0][$clog2(CACHE_WAYS)-1:0] checked_way,
    output logic [1:0]                         lane_retire,

    // Data checks of the scrub
    input  logic                          scrub_data_bad,
    input  logic                          scrub_data_good,
    input  logic [$clog2(CACHE_SETS)-1:0] scrub_check_set,
    input  logic [$clog2(CACHE_WAYS)-1:0] scrub_check_way,
    output logic                          scrub_retire,

    // Install
    input logic                          install,
    input logic [$clog2(CACHE_SETS)-1:0] install_set,
    input logic [$clog2(CACHE_WAYS)-1:0] install_way
);

  // Flops without reset, cleared by the sweep after reset like the tags
  logic [CACHE_WAYS-1:0] suspect_q   [CACHE_SETS];
  logic [CACHE_WAYS-1:0] refilled_q  [CACHE_SETS];
  logic [CACHE_WAYS-1:0] retired_q   [CACHE_SETS];

  logic [           1:0] lane_failed;
  logic                  same_line;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      probe_retired[lane] = retired_q[probe_set[lane]];
    end
  end

  assign scrub_retired = retired_q[scrub_set][scrub_way];

  // ==========================================================================
  // Retirement
  // ==========================================================================

  // A failing data check makes its way suspect. A failure of data installed
  // into a suspect way retires the way, while further failures of the line
  // that first failed do not, so that a single upset never retires a way.
  // A hit read before the retirement cleared the tag can fail once more, and
  // it retires nothing again.
  assign lane_failed = lane_checked & lane_bad;
  assign same_line = (checked_set[0] == checked_set[1]) && (checked_way[0] == checked_way[1]);

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_retire[lane] = lane_failed[lane] && suspect_q[checked_set[lane]][checked_way[lane]]
                       && refilled_q[checked_set[lane]][checked_way[lane]]
                       && !retired_q[checked_set[lane]][checked_way[lane]];
    end
    if (lane_retire[0] && same_line) begin
      lane_retire[1] = 1'b0;
    end
  end

  assign scrub_retire = scrub_data_bad && suspect_q[scrub_check_set][scrub_check_way]
                     && refilled_q[scrub_check_set][scrub_check_way]
                     && !retired_q[scrub_check_set][scrub_check_way];

  // ==========================================================================
  // Way state
  // ==========================================================================

  // A scrub check never meets a lookup check. Passes are written first so
  // that a failure of the other copy in the same cycle wins.
  always_ff @(posedge clk) begin
    if (sweep_active) begin
      suspect_q[sweep_set]  <= '0;
      refilled_q[sweep_set] <= '0;
      retired_q[sweep_set]  <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (lane_checked[lane] && !lane_bad[lane]) begin
          suspect_q[checked_set[lane]][checked_way[lane]]  <= 1'b0;
          refilled_q[checked_set[lane]][checked_way[lane]] <= 1'b0;
        end
      end
      if (scrub_data_good) begin
        suspect_q[scrub_check_set][scrub_check_way]  <= 1'b0;
        refilled_q[scrub_check_set][scrub_check_way] <= 1'b0;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (lane_failed[lane]) begin
          suspect_q[checked_set[lane]][checked_way[lane]] <= 1'b1;
          refilled_q[checked_set[lane]][checked_way[lane]] <=
              refilled_q[checked_set[lane]][checked_way[lane]]
              && suspect_q[checked_set[lane]][checked_way[lane]];
        end
        if (lane_retire[lane]) begin
          retired_q[checked_set[lane]][checked_way[lane]] <= 1'b1;
        end
      end
      if (scrub_data_bad) begin
        suspect_q[scrub_check_set][scrub_check_way] <= 1'b1;
        refilled_q[scrub_check_set][scrub_check_way] <=
            refilled_q[scrub_check_set][scrub_check_way]
            && suspect_q[scrub_check_set][scrub_check_way];
      end
      if (scrub_retire) begin
        retired_q[scrub_check_set][scrub_check_way] <= 1'b1;
      end
      if (install && suspect_q[install_set][install_way]) begin
        refilled_q[install_set][install_way] <= 1'b1;
      end
    end
  end

endmodule
