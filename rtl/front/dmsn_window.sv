// ============================================================================
// dmsn_window.sv : case fold and window history per beat
// ============================================================================

module dmsn_window
  import dmsn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          ingress_window_valid,
    input ingress_beat_t ingress_window_beat,

    output logic        window_hash_valid,
    output scan_beat_t  window_hash_beat,
    output probe_mask_t window_hash_window_valid
);

  localparam int REACH_BITS = POS_BITS + 1;

  typedef logic [BEAT_COUNT_BITS-1:0] count_t;
  typedef logic [REACH_BITS-1:0] reach_t;

  function automatic byte_t fold(input byte_t value);
    return (value >= 8'h41 && value <= 8'h5A) ? (value | 8'h20) : value;
  endfunction

  // ==========================================================================
  // History before the beat
  // ==========================================================================

  byte_t         [HISTORY_BYTES-1:0] history_q;
  byte_t         [HISTORY_BYTES-1:0] history_before;
  byte_t         [HISTORY_BYTES-1:0] history_after;
  window_bytes_t                     raw;
  window_bytes_t                     folded;

  assign history_before = ingress_window_beat.meta.first ? ingress_window_beat.carry : history_q;
  assign raw = window_bytes_t'({ingress_window_beat.data, history_before});

  // Only a packet's last beat can be partial, so a beat with bytes always
  // moves the history by a whole beat
  assign history_after = raw[WINDOW_BYTES-1-:HISTORY_BYTES];

  always_ff @(posedge clk) begin
    if (ingress_window_valid
        && (ingress_window_beat.meta.first || (ingress_window_beat.meta.count != '0))) begin
      history_q <= (ingress_window_beat.meta.count != '0) ? history_after : history_before;
    end
  end

  // ==========================================================================
  // Fold and window validity
  // ==========================================================================

  logic        [REACH_BITS-1:0] reach;
  probe_mask_t                  window_valid;

  always_comb begin
    for (int index = 0; index < WINDOW_BYTES; index++) begin
      folded[index] = fold(raw[index]);
    end
  end

  // Window (p, L) is valid when offset + carried + p + 1 >= L, which
  // compares one sum against a constant per position and class
  assign reach = REACH_BITS'(ingress_window_beat.meta.offset)
               + REACH_BITS'(ingress_window_beat.meta.carried);

  always_comb begin
    for (int position = 0; position < BEAT_BYTES; position++) begin
      for (int index = 0; index < CLASSES; index++) begin
        int needed;
        needed = class_length(index) - position - 1;
        window_valid[position][index] =
            (ingress_window_beat.meta.count > count_t'(position))
            && ((needed <= 0) || (reach >= reach_t'(needed)));
      end
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_hash_valid <= 1'b0;
    end else begin
      window_hash_valid <= ingress_window_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_window_valid) begin
      window_hash_beat.meta    <= ingress_window_beat.meta;
      window_hash_beat.raw     <= raw;
      window_hash_beat.folded  <= folded;
      window_hash_window_valid <= window_valid;
    end
  end

endmodule
