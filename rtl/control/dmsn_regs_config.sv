// ============================================================================
// dmsn_regs_config.sv : configuration registers and their write merge
// ============================================================================

module dmsn_regs_config
  import dmsn_pkg::*;
  import dmsn_regs_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 init_done,
    input  logic                                 write_fire,
    input  logic          [  AXIL_ADDR_BITS-1:0] write_address_q,
    input  word_t                                write_data_q,
    input  logic          [                 3:0] write_strobe_q,
    input  group_mask_t                          police_enable,
    input  police_rate_t  [          GROUPS-1:0] police_rate,
    input  police_burst_t [          GROUPS-1:0] police_burst,
    output config_t                              regs_config,
    output logic                                 regs_command_restart,
    output word_t                                ctrl_q,
    output logic                                 snapshot_q,
    output causes_t                              int_enable_q,
    output logic          [   AXI_ADDR_BITS-1:0] table_base_q,
    output logic          [   AXI_ADDR_BITS-1:0] table_base1,
    output logic          [   AXI_ADDR_BITS-1:0] ring_base_q,
    output logic          [                 4:0] ring_size_q,
    output logic          [                15:0] ring_producer_q,
    output logic          [                 7:0] chain_limit_q,
    output gen_t                                 drain_gen_q,
    output logic          [HOLD_WINDOW_BITS-1:0] hold_window_q,
    output word_t                                hold_limit_q
);

  logic  scrub_enable_q;
  logic  restart_q;
  word_t write_merged;

  // Merged write value for the addressed register
  always_comb begin
    case (write_address_q)
      ADDRESS_CTRL: write_merged = merge(ctrl_q, write_data_q, write_strobe_q);
      ADDRESS_INT_ENABLE: write_merged = merge(word_t'(int_enable_q), write_data_q, write_strobe_q);
      ADDRESS_TABLE_BASE_LO: write_merged = merge(table_base_q[31:0], write_data_q, write_strobe_q);
      ADDRESS_TABLE_BASE_HI:
      write_merged = merge(table_base_q[63:32], write_data_q, write_strobe_q);
      ADDRESS_RING_BASE_LO: write_merged = merge(ring_base_q[31:0], write_data_q, write_strobe_q);
      ADDRESS_RING_BASE_HI: write_merged = merge(ring_base_q[63:32], write_data_q, write_strobe_q);
      ADDRESS_RING_SIZE: write_merged = merge(word_t'(ring_size_q), write_data_q, write_strobe_q);
      ADDRESS_RING_PRODUCER:
      write_merged = merge(word_t'(ring_producer_q), write_data_q, write_strobe_q);
      ADDRESS_CHAIN_LIMIT:
      write_merged = merge(word_t'(chain_limit_q), write_data_q, write_strobe_q);
      ADDRESS_DRAIN_GEN_LO: write_merged = merge(drain_gen_q[31:0], write_data_q, write_strobe_q);
      ADDRESS_DRAIN_GEN_HI: write_merged = merge(drain_gen_q[63:32], write_data_q, write_strobe_q);
      ADDRESS_HOLD_WINDOW:
      write_merged = merge(word_t'(hold_window_q), write_data_q, write_strobe_q);
      ADDRESS_HOLD_LIMIT: write_merged = merge(hold_limit_q, write_data_q, write_strobe_q);
      ADDRESS_TABLE_BASE1_LO: write_merged = merge(table_base1[31:0], write_data_q, write_strobe_q);
      ADDRESS_TABLE_BASE1_HI:
      write_merged = merge(table_base1[63:32], write_data_q, write_strobe_q);
      default: write_merged = merge('0, write_data_q, write_strobe_q);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q          <= CTRL_RESET;
      restart_q       <= 1'b0;
      snapshot_q      <= 1'b0;
      int_enable_q    <= '0;
      table_base_q    <= '0;
      ring_base_q     <= '0;
      ring_size_q     <= '0;
      ring_producer_q <= '0;
      chain_limit_q   <= 8'd4;
      drain_gen_q     <= '1;
      hold_window_q   <= HOLD_WINDOW_RESET;
      hold_limit_q    <= HOLD_LIMIT_RESET;
    end else begin
      restart_q  <= 1'b0;
      snapshot_q <= 1'b0;
      if (write_fire) begin
        case (write_address_q)
          ADDRESS_CTRL: begin
            ctrl_q    <= write_merged & CTRL_WRITABLE;
            restart_q <= write_merged[CTRL_ENGINE_RESTART] && write_strobe_q[0];
          end
          ADDRESS_INT_ENABLE:    int_enable_q <= causes_t'(write_merged);
          ADDRESS_TABLE_BASE_LO: table_base_q[31:0] <= write_merged;
          ADDRESS_TABLE_BASE_HI: table_base_q[63:32] <= write_merged;
          ADDRESS_RING_BASE_LO:  ring_base_q[31:0] <= write_merged;
          ADDRESS_RING_BASE_HI:  ring_base_q[63:32] <= write_merged;
          ADDRESS_RING_SIZE:     ring_size_q <= write_merged[4:0];
          ADDRESS_RING_PRODUCER: ring_producer_q <= write_merged[15:0];
          ADDRESS_CHAIN_LIMIT:   chain_limit_q <= write_merged[7:0];
          ADDRESS_DRAIN_GEN_LO:  drain_gen_q[31:0] <= write_merged;
          ADDRESS_DRAIN_GEN_HI:  drain_gen_q[63:32] <= write_merged;
          ADDRESS_SNAPSHOT:      snapshot_q <= write_merged[0] && write_strobe_q[0];
          ADDRESS_HOLD_WINDOW:   hold_window_q <= write_merged[HOLD_WINDOW_BITS-1:0];
          ADDRESS_HOLD_LIMIT:    hold_limit_q <= write_merged;
          default:               ;
        endcase
      end
    end
  end

  // The second channel's base exists in two-channel builds only, and reads
  // zero and ignores writes in the others
  if (CHANNELS > 1) begin : g_table_base1
    logic [AXI_ADDR_BITS-1:0] table_base1_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_base1_q <= '0;
      end else if (write_fire && write_address_q == ADDRESS_TABLE_BASE1_LO) begin
        table_base1_q[31:0] <= write_merged;
      end else if (write_fire && write_address_q == ADDRESS_TABLE_BASE1_HI) begin
        table_base1_q[63:32] <= write_merged;
      end
    end

    assign table_base1 = table_base1_q;
  end else begin : g_one_channel
    assign table_base1 = '0;
  end

  assign regs_config = '{
          scan_enable: ctrl_q[CTRL_SCAN_ENABLE],
          first_match_mode: ctrl_q[CTRL_FIRST_MATCH],
          engine_enable: ctrl_q[CTRL_ENGINE_ENABLE],
          table_base: table_base_q,
          table_base1: table_base1,
          ring_base: ring_base_q,
          ring_size_log2: ring_size_q,
          ring_producer: ring_producer_q,
          chain_limit: chain_limit_q,
          drain_gen: drain_gen_q,
          reassembly_enable: ctrl_q[CTRL_REASSEMBLY],
          hold_window: {1'b0, hold_window_q},
          hold_limit: hold_limit_q,
          scrub_enable: scrub_enable_q,
          police_enable: police_enable,
          police_rate: police_rate,
          police_burst: police_burst
      };

  // The units end their own sweeps before INIT_DONE, and a CTRL write made
  // during the sweep takes effect when it ends, so the scrubs wait for it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_enable_q <= 1'b0;
    end else begin
      scrub_enable_q <= ctrl_q[CTRL_SCRUB_ENABLE] && init_done;
    end
  end

  assign regs_command_restart = restart_q;

endmodule
