// ============================================================================
// gap_ghost.sv : ingress packet gap against its original count
// ============================================================================

module ingress_gap_ghost (
    input logic clk,
    input logic rst_n
);

  logic       started = 1'b0;
  logic [1:0] ghost;
  logic [1:0] gap_count;
  logic       accept;
  logic       last;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (!rst_n);
  end

  // Original count: two after a last beat, down to zero
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghost <= 2'd0;
    end else if (accept && last) begin
      ghost <= 2'd2;
    end else if (ghost != 2'd0) begin
      ghost <= ghost - 2'd1;
    end
  end

  always @* begin
    if (started && rst_n) begin
      assert (ghost != 2'd3);
      assert (gap_count == ((ghost == 2'd1) ? 2'd3 : ghost));
    end
  end

  dmsn_ingress u_unit (
      .clk    (clk),
      .rst_n  (rst_n),
      .gap_q  (gap_count),
      .accept (accept),
      .in_last(last)
  );

endmodule
