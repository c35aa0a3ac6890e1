// ============================================================================
// dmsn_ingress_stage_copy.sv : ingress stage 3 and 4 fields from stage 1
// ============================================================================

// The stages move every cycle, and each field is loaded with its stage's
// valid, as in ingress. The flow context checker reads this copy, and the
// ingress checker holds it against the real stages.
module dmsn_ingress_stage_copy
  import dmsn_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                valid_s1,
    input  logic                first_s1,
    input  logic [SEQ_BITS-1:0] seq_s1,
    input  logic                divert_s3,
    output logic                valid_s3,
    output logic                first_s3,
    output logic                valid_s4,
    output logic                divert_s4,
    output logic [SEQ_BITS-1:0] seq_s4
);

  logic                valid_s2;
  logic                first_s2;
  logic [SEQ_BITS-1:0] seq_s2;
  logic [SEQ_BITS-1:0] seq_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      first_s2 <= first_s1;
      seq_s2   <= seq_s1;
    end
    if (valid_s2) begin
      first_s3 <= first_s2;
      seq_s3   <= seq_s2;
    end
    if (valid_s3) begin
      seq_s4    <= seq_s3;
      divert_s4 <= divert_s3;
    end
  end

endmodule
