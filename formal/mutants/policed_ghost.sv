// ============================================================================
// policed_ghost.sv : release policed flags against the collector's writes
// ============================================================================

module release_policed_ghost (
    input logic clk,
    input logic rst_n
);

  // Small build
  localparam int TAGS = 128;
  localparam int TAG_BITS = 7;

  logic                started = 1'b0;
  logic [    TAGS-1:0] written_q;
  logic [    TAGS-1:0] flag_q;
  logic [    TAGS-1:0] policed;
  logic [TAG_BITS-1:0] free_tag;
  logic                tag_free;
  logic                policed_valid;
  logic [TAG_BITS-1:0] policed_tag;
  logic                policed_flag;
  logic                report_done;
  logic [TAG_BITS-1:0] report_tag;
  logic                report_policed;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (!rst_n);
  end

  // Flags written since each tag was last freed. The original reads such a
  // flag and zero for any other tag.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      flag_q    <= '0;
    end else begin
      if (tag_free) begin
        written_q[free_tag] <= 1'b0;
      end
      if (policed_valid) begin
        written_q[policed_tag] <= 1'b1;
        flag_q[policed_tag]    <= policed_flag;
      end
    end
  end

  // The collector flags every packet after its tag is taken and before its
  // report, which the release checker asserts in every testbench
  always @* begin
    if (started && rst_n && report_done) assume (written_q[report_tag]);
  end

  integer tag;

  always @* begin
    if (started && rst_n) begin
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        if (written_q[tag]) assert (policed[tag] == flag_q[tag]);
      end
      if (report_done) assert (report_policed == (written_q[report_tag] && flag_q[report_tag]));
    end
  end

  dmsn_release u_unit (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .collector_release_policed_valid(policed_valid),
      .collector_release_policed_tag  (policed_tag),
      .collector_release_policed_flag (policed_flag),
      .release_ingress_tag_free       (tag_free),
      .policed_q                      (policed),
      .free_tag_q                     (free_tag),
      .egress_reorder_report_done     (report_done),
      .reorder_egress_report_tag      (report_tag),
      .release_egress_report_policed  (report_policed)
  );

endmodule
