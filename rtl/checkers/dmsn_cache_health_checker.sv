// ============================================================================
// dmsn_cache_health_checker.sv : retired-way reads of the record cache
// ============================================================================

module dmsn_cache_health_checker
  import dmsn_pkg::*;
(
    input logic                                                  clk,
    input logic [                   1:0][$clog2(CACHE_SETS)-1:0] probe_set,
    input logic [                   1:0][        CACHE_WAYS-1:0] probe_retired,
    input logic [$clog2(CACHE_SETS)-1:0]                         scrub_set,
    input logic [$clog2(CACHE_WAYS)-1:0]                         scrub_way,
    input logic                                                  scrub_retired,
    input logic [        CACHE_WAYS-1:0]                         retired_q    [CACHE_SETS]
);

  // The parity checker reads the retired ways through these outputs. The
  // unit has no reset and the reads are plain selects, so they are checked
  // in every cycle, unknown bits included.
  retired_read :
  assert property (@(posedge clk)
    probe_retired[0] === retired_q[probe_set[0]] && probe_retired[1] === retired_q[probe_set[1]]
    && scrub_retired === retired_q[scrub_set][scrub_way]);

endmodule

bind dmsn_cache_health dmsn_cache_health_checker u_cache_health_checker (
    .clk          (clk),
    .probe_set    (probe_set),
    .probe_retired(probe_retired),
    .scrub_set    (scrub_set),
    .scrub_way    (scrub_way),
    .scrub_retired(scrub_retired),
    .retired_q    (retired_q)
);
