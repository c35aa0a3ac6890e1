// ============================================================================
// dmsn_fifo_dual.sv : flop FIFO with two pushes and one pop
// ============================================================================

// The writer checks the count for room before it pushes. Push slot 0 goes
// ahead of slot 1, and a lone push may use either slot.
module dmsn_fifo_dual #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [                1:0]            push,
    input  logic [                1:0][WIDTH-1:0] push_data,
    input  logic                                  pop,
    output logic                                  pop_valid,
    output logic [          WIDTH-1:0]            pop_data,
    output logic [$clog2(DEPTH+1)-1:0]            count
);

  localparam int POINTER_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_BITS = $clog2(DEPTH + 1);
  localparam logic [POINTER_BITS-1:0] LAST_POINTER = POINTER_BITS'(DEPTH - 1);

  typedef logic [POINTER_BITS-1:0] pointer_t;

  function automatic pointer_t advance(input pointer_t pointer);
    return (pointer == LAST_POINTER) ? '0 : pointer + 1'b1;
  endfunction

  logic     [     WIDTH-1:0] storage_q       [DEPTH];
  pointer_t                  write_pointer_q;
  pointer_t                  read_pointer_q;
  logic     [COUNT_BITS-1:0] count_q;
  pointer_t [           1:0] slot;
  logic     [           1:0] pushes;

  assign pop_valid = (count_q != '0);
  assign pop_data  = storage_q[read_pointer_q];
  assign count     = count_q;

  assign pushes    = 2'(push[0]) + 2'(push[1]);
  assign slot[0]   = write_pointer_q;
  assign slot[1]   = push[0] ? advance(write_pointer_q) : write_pointer_q;

  // Storage
  always_ff @(posedge clk) begin
    for (int port = 0; port < 2; port++) begin
      if (push[port]) begin
        storage_q[slot[port]] <= push_data[port];
      end
    end
  end

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      if (pushes == 2'd2) begin
        write_pointer_q <= advance(advance(write_pointer_q));
      end else if (pushes == 2'd1) begin
        write_pointer_q <= advance(write_pointer_q);
      end
      if (pop) begin
        read_pointer_q <= advance(read_pointer_q);
      end
      count_q <= count_q + COUNT_BITS'(pushes) - COUNT_BITS'(pop);
    end
  end

endmodule
