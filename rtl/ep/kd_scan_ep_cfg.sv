// =============================================================================
// kd_scan_ep_cfg.sv : endpoint CONFIG registers and write legality
// =============================================================================

module kd_scan_ep_cfg
  import kd_pkg::*;
  import kd_ep_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_running,

  // Pair words from the parser
  input  logic                    i_index_take,
  input  logic                    i_write,
  input  logic [DATA_W-1:0]       i_data,
  output logic                    o_legal,

  // Scan registers
  output logic [CHAIN_CNT_W-1:0]  o_chains,
  output logic [SCAN_LEN_W-1:0]   o_length,
  output capture_mode_e           o_capmode,
  output logic [GAP_W-1:0]        o_gap,
  output logic [DEAD_W-1:0]       o_dead,
  output ep_mode_e                o_mode,
  output logic [CI_W-1:0]         o_ci,
  output logic [W_W-1:0]          o_warm,

  // Logic BIST registers
  output logic [GEN_W-1:0]        o_lb_seed,
  output logic [LB_COUNT_W-1:0]   o_lb_count,
  output logic [MISR_W-1:0]       o_lb_expect,
  output logic [MAX_CHAINS-1:0]   o_lb_mask,

  // Effects of a taken pair
  output logic                    o_resize,
  output logic                    o_mode_change,
  output logic                    o_clear_logs,
  output logic                    o_clear_count,
  output logic                    o_lb_start,
  output logic                    o_lb_continue,
  output logic                    o_lb_compare,
  output logic                    o_lb_stop,
  output logic                    o_busy_err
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
  logic [GEN_W-1:0]        lb_seed_r;
  logic [LB_COUNT_W-1:0]   lb_count_r;
  logic [MISR_W-1:0]       lb_expect_r;
  logic [MAX_CHAINS-1:0]   lb_mask_r;

  logic                    legal;
  logic [2:0]              lb_ops;
  logic                    lb_ctrl_legal;
  logic                    taken;
  logic                    stop_pair;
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
  // Exactly one of start, continue and stop, and compare only beside start
  // or continue
  assign lb_ops        = {i_data[LB_CTRL_STOP_BIT], i_data[LB_CTRL_CONTINUE_BIT],
                          i_data[LB_CTRL_START_BIT]};
  assign lb_ctrl_legal = ((i_data & ~LB_CTRL_LEGAL) == '0) &&
                         (lb_ops != '0) && ((lb_ops & (lb_ops - 1'b1)) == '0) &&
                         !(i_data[LB_CTRL_COMPARE_BIT] && i_data[LB_CTRL_STOP_BIT]);

  always_comb begin
    legal = 1'b0;
    if (index_ok_r) begin
      case (index)
        EP_REG_CHAINS:     legal = (i_data != '0) && (i_data <= DATA_W'(MAX_CHAINS));
        EP_REG_LENGTH:     legal = (i_data != '0) && ((i_data & ~LENGTH_LEGAL) == '0);
        EP_REG_CAPMODE:    legal = ((i_data & ~CAPMODE_LEGAL) == '0);
        EP_REG_DEAD:       legal = ((i_data & ~DEAD_LEGAL) == '0);
        EP_REG_CTRL:       legal = ((i_data & ~CTRL_LEGAL) == '0);
        EP_REG_CONFIG:     legal = ((i_data & ~CONFIG_LEGAL) == '0) &&
                                   (i_data[CONFIG_CI_LSB +: CI_W] != '0) &&
                                   (i_data[CONFIG_CI_LSB +: CI_W] <= CI_W'(CI_MAX));
        EP_REG_LB_COUNT:   legal = ((i_data & ~LB_COUNT_LEGAL) == '0);
        EP_REG_LB_CTRL:    legal = lb_ctrl_legal;
        EP_REG_LB_SEED,
        EP_REG_LB_EXPECT,
        EP_REG_LB_MASK_LO,
        EP_REG_LB_MASK_HI: legal = 1'b1;
        default:           legal = 1'b0;
      endcase
    end
  end

  assign o_legal = legal;

  // ===========================================================================
  // Write decode
  // ===========================================================================
  // While a segment runs only a stop takes effect. Every other legal pair is
  // ignored and sets the busy error.
  assign taken     = i_write && legal;
  assign stop_pair = (index == EP_REG_LB_CTRL) && i_data[LB_CTRL_STOP_BIT];
  assign apply     = taken && !i_running;

  assign o_busy_err    = taken && i_running && !stop_pair;
  assign o_lb_stop     = taken && i_running && stop_pair;
  assign o_lb_start    = apply && (index == EP_REG_LB_CTRL) && i_data[LB_CTRL_START_BIT];
  assign o_lb_continue = apply && (index == EP_REG_LB_CTRL) && i_data[LB_CTRL_CONTINUE_BIT];
  assign o_lb_compare  = i_data[LB_CTRL_COMPARE_BIT];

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
      lb_seed_r   <= '0;
      lb_count_r  <= '0;
      lb_expect_r <= '0;
      lb_mask_r   <= '0;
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
        EP_REG_LB_SEED: begin
          lb_seed_r <= i_data;
        end
        EP_REG_LB_COUNT: begin
          lb_count_r <= i_data[LB_COUNT_W-1:0];
        end
        EP_REG_LB_EXPECT: begin
          lb_expect_r <= i_data;
        end
        EP_REG_LB_MASK_LO: begin
          lb_mask_r[DATA_W-1:0] <= i_data;
        end
        EP_REG_LB_MASK_HI: begin
          lb_mask_r[MAX_CHAINS-1:DATA_W] <= i_data;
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
  assign o_lb_seed   = lb_seed_r;
  assign o_lb_count  = lb_count_r;
  assign o_lb_expect = lb_expect_r;
  assign o_lb_mask   = lb_mask_r;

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
  a_lb_one_pulse : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({o_lb_start, o_lb_continue, o_lb_stop, o_busy_err}));
  a_frozen_in_segment : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_running |=> ($stable(chains_r) && $stable(length_r) && $stable(capmode_r) &&
                   $stable(gap_r) && $stable(dead_r) && $stable(lb_count_r) &&
                   $stable(lb_expect_r) && $stable(lb_mask_r)));
`endif

endmodule
