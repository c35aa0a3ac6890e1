// ============================================================================
// dmsn_cache_fills_formal.sv : fill requests, channels and fill ID reuse
// ============================================================================

module dmsn_cache_fills_formal
  import dmsn_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic     [CHANNELS-1:0] cache_axi_valid,
    input fill_id_t [CHANNELS-1:0] cache_axi_id,
    input record_t  [CHANNELS-1:0] cache_axi_record,
    input logic     [CHANNELS-1:0] axi_cache_ready,
    input logic     [CHANNELS-1:0] axi_cache_valid,
    input fill_id_t [CHANNELS-1:0] axi_cache_id,
    input logic     [CHANNELS-1:0] axi_cache_last
);

  // ==========================================================================
  // Ghost: fill IDs in flight on each channel
  // ==========================================================================

  // An ID is in flight from the cycle its request is taken until its last
  // beat has returned on the same channel
  logic [CHANNELS-1:0][FILLS-1:0] outstanding_q;
  logic [CHANNELS-1:0]            issue;
  logic [CHANNELS-1:0]            ended;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      issue[channel] = cache_axi_valid[channel] && axi_cache_ready[channel];
      ended[channel] = axi_cache_valid[channel] && axi_cache_last[channel];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (ended[channel]) begin
          outstanding_q[channel][axi_cache_id[channel]] <= 1'b0;
        end
        if (issue[channel]) begin
          outstanding_q[channel][cache_axi_id[channel]] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Terms
  // ==========================================================================

  // Record r goes to channel r[0] in a two-channel build
  logic [CHANNELS-1:0] channel_ok;
  logic [CHANNELS-1:0] reuse_ok;
  logic [CHANNELS-1:0] return_ok;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      channel_ok[channel] = !cache_axi_valid[channel] || (CHANNELS == 1)
                         || (int'(cache_axi_record[channel][0]) == channel);
      reuse_ok[channel] = !issue[channel] || !outstanding_q[channel][cache_axi_id[channel]];
      return_ok[channel] = !axi_cache_valid[channel]
                        || outstanding_q[channel][axi_cache_id[channel]];
    end
  end

`ifdef FORMAL

  // ==========================================================================
  // Assertions, formal
  // ==========================================================================

  // The responder of the harness answers only IDs in flight, so return_ok
  // is its assumption there
  always @(posedge clk) begin
    if (rst_n) begin
      cache_fill_channel : assert (&channel_ok);
      cache_fill_id_reuse : assert (&reuse_ok);
    end
  end

`else

  // ==========================================================================
  // Assertions, simulation
  // ==========================================================================

  cache_fill_channel :
  assert property (@(posedge clk) disable iff (!rst_n) &channel_ok);

  cache_fill_id_reuse :
  assert property (@(posedge clk) disable iff (!rst_n) &reuse_ok);

  cache_fill_return_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) &return_ok);

`endif

endmodule

`ifndef FORMAL
bind dmsn_cache dmsn_cache_fills_formal u_cache_fills_formal (
    .clk             (clk),
    .rst_n           (rst_n),
    .cache_axi_valid (cache_axi_valid),
    .cache_axi_id    (cache_axi_id),
    .cache_axi_record(cache_axi_record),
    .axi_cache_ready (axi_cache_ready),
    .axi_cache_valid (axi_cache_valid),
    .axi_cache_id    (axi_cache_id),
    .axi_cache_last  (axi_cache_last)
);
`endif
