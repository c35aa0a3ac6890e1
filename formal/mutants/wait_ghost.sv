// ============================================================================
// wait_ghost.sv : tracker immediate wait against its original count
// ============================================================================

module tracker_wait_ghost (
    input logic clk,
    input logic rst_n
);

  logic       started = 1'b0;
  logic [2:0] ghost;
  logic [2:0] wait_count;
  logic       pop;
  logic       nonempty;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (!rst_n);
  end

  // Original count: up from zero, held at four
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghost <= 3'd0;
    end else if (pop || !nonempty) begin
      ghost <= 3'd0;
    end else if (ghost != 3'd4) begin
      ghost <= ghost + 3'd1;
    end
  end

  always @* begin
    if (started && rst_n) begin
      assert (ghost <= 3'd4);
      assert (wait_count == 3'd0 - ghost);
    end
  end

  dmsn_tracker_entries u_unit (
      .clk               (clk),
      .rst_n             (rst_n),
      .immediate_wait_q  (wait_count),
      .immediate_pop     (pop),
      .immediate_nonempty(nonempty)
  );

endmodule
