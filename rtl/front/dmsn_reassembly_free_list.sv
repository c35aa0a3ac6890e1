// ============================================================================
// dmsn_reassembly_free_list.sv : free index list without a reset sweep
// ============================================================================

// Indexes never used are handed out from a counter first, so the RAM needs
// no clearing after reset. Returned indexes queue in a RAM FIFO whose head is
// read ahead, so one index can be taken every cycle.
module dmsn_reassembly_free_list #(
    parameter int COUNT = 64
) (
    input  logic                     clk,
    input  logic                     rst_n,
    output logic                     available,
    output logic [$clog2(COUNT)-1:0] index,
    input  logic                     take,
    input  logic                     give_valid,
    input  logic [$clog2(COUNT)-1:0] give_index
);

  localparam int INDEX_BITS = $clog2(COUNT);

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [INDEX_BITS:0] count_t;

  if ((1 << INDEX_BITS) != COUNT) begin : g_size_check
    $error("a free list must hold a power of two indexes");
  end

  // ==========================================================================
  // Never-used indexes
  // ==========================================================================

  count_t fresh_q;
  logic   fresh;
  logic   take_fresh;

  assign fresh = !fresh_q[INDEX_BITS];
  assign take_fresh = take && fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (take_fresh) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // ==========================================================================
  // Returned indexes
  // ==========================================================================

  index_t write_pointer_q;
  index_t read_pointer_q;
  count_t stored_q;
  logic   landing_q;
  logic   head_valid_q;
  index_t head_q;
  index_t read_data;
  logic   head_present;
  index_t head;
  logic   take_head;
  logic   read;

  assign head_present = head_valid_q || landing_q;
  assign head = landing_q ? read_data : head_q;
  assign take_head = take && !fresh;
  assign read = (stored_q != '0) && (!head_present || take_head);

  dmsn_ram_1r1w #(
      .DEPTH(COUNT),
      .WIDTH(INDEX_BITS)
  ) u_ram (
      .clk          (clk),
      .write_enable (give_valid),
      .write_address(write_pointer_q),
      .write_data   (give_index),
      .read_enable  (read),
      .read_address (read_pointer_q),
      .read_data    (read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      landing_q       <= 1'b0;
      head_valid_q    <= 1'b0;
    end else begin
      if (give_valid) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (read) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      if (give_valid != read) begin
        stored_q <= give_valid ? stored_q + 1'b1 : stored_q - 1'b1;
      end
      landing_q    <= read;
      head_valid_q <= head_present && !take_head;
    end
  end

  always_ff @(posedge clk) begin
    if (landing_q) begin
      head_q <= read_data;
    end
  end

  // ==========================================================================
  // Head
  // ==========================================================================

  assign available = fresh || head_present;
  assign index = fresh ? fresh_q[INDEX_BITS-1:0] : head;

endmodule
