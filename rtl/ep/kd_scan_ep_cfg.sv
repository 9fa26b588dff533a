// =============================================================================
// kd_scan_ep_cfg.sv : endpoint CONFIG registers and write legality
// =============================================================================

module kd_scan_ep_cfg
  import kd_pkg::*;
  import kd_ep_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // Pair words from the parser
  input  logic                    i_index_take,
  input  logic                    i_write,
  input  logic [DATA_W-1:0]       i_data,
  output logic                    o_legal,

  // Registers
  output logic [CHAIN_CNT_W-1:0]  o_chains,
  output logic [SCAN_LEN_W-1:0]   o_length,
  output capture_mode_e           o_capmode,
  output logic [GAP_W-1:0]        o_gap,
  output logic [DEAD_W-1:0]       o_dead,
  output ep_mode_e                o_mode,
  output logic [CI_W-1:0]         o_ci,
  output logic [W_W-1:0]          o_warm,

  // Effects of a taken pair
  output logic                    o_resize,
  output logic                    o_mode_change,
  output logic                    o_clear_logs,
  output logic                    o_clear_count
);

  logic [3:0]              index_r;
  logic                    index_ok_r;
  ep_reg_e                 index;

  logic [CHAIN_CNT_W-1:0]  chains_r;
  logic [SCAN_LEN_W-1:0]   length_r;
  capture_mode_e           capmode_r;
  logic [GAP_W-1:0]        gap_r;
  logic [DEAD_W-1:0]       dead_r;
  ep_mode_e                mode_r;
  logic [CI_W-1:0]         ci_r;
  logic [W_W-1:0]          warm_r;

  logic                    legal;
  logic                    apply;

  assign index = ep_reg_e'(index_r);

  // ===========================================================================
  // Register index
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r    <= '0;
      index_ok_r <= 1'b0;
    end else if (i_index_take) begin
      index_r    <= i_data[3:0];
      index_ok_r <= (i_data < DATA_W'(NUM_EP_REGS));
    end
  end

  // ===========================================================================
  // Legality
  // ===========================================================================
  always_comb begin
    legal = 1'b0;
    if (index_ok_r) begin
      case (index)
        EP_REG_CHAINS:  legal = (i_data != '0) && (i_data <= DATA_W'(MAX_CHAINS));
        EP_REG_LENGTH:  legal = (i_data != '0) && ((i_data & ~LENGTH_LEGAL) == '0);
        EP_REG_CAPMODE: legal = ((i_data & ~CAPMODE_LEGAL) == '0);
        EP_REG_DEAD:    legal = ((i_data & ~DEAD_LEGAL) == '0);
        EP_REG_CTRL:    legal = ((i_data & ~CTRL_LEGAL) == '0);
        EP_REG_CONFIG:  legal = ((i_data & ~CONFIG_LEGAL) == '0) &&
                                (i_data[CONFIG_CI_LSB +: CI_W] != '0) &&
                                (i_data[CONFIG_CI_LSB +: CI_W] <= CI_W'(CI_MAX));
        default:        legal = 1'b0;
      endcase
    end
  end

  assign o_legal = legal;

  // ===========================================================================
  // Write decode
  // ===========================================================================
  assign apply = i_write && legal;

  assign o_resize      = apply && ((index == EP_REG_CHAINS) || (index == EP_REG_LENGTH) ||
                                   (index == EP_REG_CONFIG));

  // A change of mode clears the logs so that no log mixes the two modes
  assign o_mode_change = apply && (index == EP_REG_CONFIG) &&
                         (i_data[CONFIG_MODE_BIT] != mode_r);
  assign o_clear_logs  = (apply && (index == EP_REG_CTRL) && i_data[EP_CTRL_CLEAR_LOGS_BIT]) ||
                         o_mode_change;
  assign o_clear_count = apply && (index == EP_REG_CTRL) && i_data[EP_CTRL_CLEAR_COUNT_BIT];

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chains_r    <= CHAIN_CNT_W'(1);
      length_r    <= SCAN_LEN_W'(1);
      capmode_r   <= CAPMODE_STUCK_AT;
      gap_r       <= '0;
      dead_r      <= '0;
      mode_r      <= ep_mode_e'(CONFIG_RESET[CONFIG_MODE_BIT]);
      ci_r        <= CONFIG_RESET[CONFIG_CI_LSB +: CI_W];
      warm_r      <= CONFIG_RESET[CONFIG_W_LSB +: W_W];
    end else if (apply) begin
      case (index)
        EP_REG_CHAINS: begin
          chains_r <= CHAIN_CNT_W'(i_data);
        end
        EP_REG_LENGTH: begin
          length_r <= SCAN_LEN_W'(i_data);
        end
        EP_REG_CAPMODE: begin
          capmode_r <= capture_mode_e'(i_data[CAPMODE_MODE_BIT]);
          gap_r     <= i_data[CAPMODE_GAP_LSB +: GAP_W];
        end
        EP_REG_DEAD: begin
          dead_r <= i_data[DEAD_W-1:0];
        end
        EP_REG_CONFIG: begin
          mode_r <= ep_mode_e'(i_data[CONFIG_MODE_BIT]);
          ci_r   <= i_data[CONFIG_CI_LSB +: CI_W];
          warm_r <= i_data[CONFIG_W_LSB +: W_W];
        end
        default: begin
        end
      endcase
    end
  end

  assign o_chains    = chains_r;
  assign o_length    = length_r;
  assign o_capmode   = capmode_r;
  assign o_gap       = gap_r;
  assign o_dead      = dead_r;
  assign o_mode      = mode_r;
  assign o_ci        = ci_r;
  assign o_warm      = warm_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_config_legal : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ci_r != '0) && (ci_r <= CI_W'(CI_MAX)));
  a_chains_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (chains_r != '0) && (chains_r <= CHAIN_CNT_W'(MAX_CHAINS)));
  a_length_nonzero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    length_r != '0);
  a_index_not_data : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_index_take && i_write));
`endif

endmodule
