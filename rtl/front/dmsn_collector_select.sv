// ============================================================================
// dmsn_collector_select.sv : lowest set hit bit of a beat
// ============================================================================

module dmsn_collector_select #(
    parameter int HIT_BITS   = 256,
    parameter int INDEX_BITS = $clog2(HIT_BITS)
) (
    input  logic [  HIT_BITS-1:0] remaining,
    output logic                  found,
    output logic                  more,
    output logic [  HIT_BITS-1:0] pick,
    output logic [INDEX_BITS-1:0] index
);

  // The search is split into 16-bit groups so that the pick, the clear and
  // the test for a further hit all stay within two short prefix chains.
  localparam int GROUP_BITS = (HIT_BITS < 16) ? HIT_BITS : 16;
  localparam int GROUP_COUNT = HIT_BITS / GROUP_BITS;
  localparam int GROUP_INDEX_BITS = $clog2(GROUP_BITS);

  logic [GROUP_COUNT-1:0] group_any;
  logic [GROUP_COUNT-1:0] group_many;
  logic [GROUP_COUNT-1:0] group_first;
  logic [GROUP_COUNT-1:0][GROUP_BITS-1:0] group_pick;
  logic [GROUP_COUNT-1:0][GROUP_INDEX_BITS-1:0] group_index;
  logic [GROUP_INDEX_BITS-1:0] low_index;

  // Lowest bit of every group
  for (genvar group = 0; group < GROUP_COUNT; group++) begin : g_group
    logic [GROUP_BITS-1:0] word;

    assign word = remaining[group*GROUP_BITS+:GROUP_BITS];
    assign group_any[group] = |word;
    assign group_pick[group] = word & (~word + 1'b1);
    assign group_many[group] = |(word & ~group_pick[group]);

    always_comb begin
      group_index[group] = '0;
      for (int unsigned bit_index = 0; bit_index < unsigned'(GROUP_BITS); bit_index++) begin
        if (group_pick[group][bit_index]) begin
          group_index[group] |= GROUP_INDEX_BITS'(bit_index);
        end
      end
    end
  end

  // Lowest group with a hit
  assign group_first = group_any & (~group_any + 1'b1);
  assign found = |group_any;
  assign more = (|(group_any & ~group_first)) || (|(group_first & group_many));

  always_comb begin
    low_index = '0;
    for (int group = 0; group < GROUP_COUNT; group++) begin
      pick[group*GROUP_BITS+:GROUP_BITS] = group_first[group] ? group_pick[group] : '0;
      if (group_first[group]) begin
        low_index |= group_index[group];
      end
    end
  end

  if (GROUP_COUNT > 1) begin : g_high
    localparam int GROUP_SELECT_BITS = $clog2(GROUP_COUNT);
    logic [GROUP_SELECT_BITS-1:0] high_index;

    always_comb begin
      high_index = '0;
      for (int unsigned group = 0; group < unsigned'(GROUP_COUNT); group++) begin
        if (group_first[group]) begin
          high_index |= GROUP_SELECT_BITS'(group);
        end
      end
    end

    assign index = {high_index, low_index};
  end else begin : g_single
    assign index = low_index;
  end

endmodule
