// =============================================================================
// kd_proc_xtap.sv : external TAP master, TCK periods and TDO sampling
// =============================================================================

module kd_proc_xtap
  import kd_pkg::*;
  import kd_proc_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  // Configuration
  input  logic                  i_cfg_wr,
  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved XCFG bits are ignored
  input  logic [DATA_W-1:0]     i_cfg_data,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [XTCK_DIV_W-1:0] o_div,
  output logic [XTCK_DIV_W-1:0] o_sample,

  // One TCK period per bit
  input  logic                  i_bit_valid,
  output logic                  o_bit_ready,
  /* verilator lint_off UNUSEDSIGNAL */
  // Scan enable has no meaning on the external target
  input  tbit_t                 i_bit,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                  o_smp_valid,
  output logic                  o_smp_data,

  // TRST pulse
  input  logic                  i_trst_start,
  input  logic [INSN_IMM_W-1:0] i_trst_periods,

  input  logic                  i_abort,
  output logic                  o_idle,

  // Pins
  output logic                  o_xtck,
  output logic                  o_xtms,
  output logic                  o_xtdi,
  output logic                  o_xtrst_n,
  input  logic                  i_xtdo
);

  typedef enum logic [1:0] {
    XT_IDLE,
    XT_PERIOD,
    XT_TRST,
    XT_TRST_TAIL
  } xt_state_e;

  localparam logic [XTCK_DIV_W-1:0] DIV_MIN = XTCK_DIV_W'(XTCK_DIV_MIN);
  localparam logic [XTCK_DIV_W-1:0] DIV_MAX = XTCK_DIV_W'(XTCK_DIV_MAX);

  xt_state_e               state_r;
  xt_state_e               state_nxt;
  logic [PERIOD_W-1:0]     cnt_r;
  logic [PERIOD_W-1:0]     cnt_nxt;
  logic [XTCK_DIV_W-1:0]   div_r;
  logic [XTCK_DIV_W-1:0]   sample_r;
  logic [PERIOD_W-1:0]     rise_at_r;
  logic [PERIOD_W-1:0]     end_at_r;
  logic [INSN_IMM_W-1:0]   trst_left_r;
  logic [INSN_IMM_W-1:0]   trst_left_nxt;
  logic                    smp_en_r;
  logic                    smp_en_nxt;
  logic                    xtck_r;
  logic                    xtck_nxt;
  logic                    xtms_r;
  logic                    xtms_nxt;
  logic                    xtdi_r;
  logic                    xtdi_nxt;
  logic                    xtrst_n_r;
  logic                    xtrst_n_nxt;
  logic                    smp_valid_r;
  logic                    smp_data_r;
  logic                    tdo_sync;
  logic                    period_end;
  logic                    take_bit;

  // ---------------------------------------------------------------------------
  // TDO synchronizer
  // ---------------------------------------------------------------------------
  kd_sync #(
    .WIDTH       (1),
    .STAGES      (2),
    .RESET_VALUE (1'b0)
  ) u_tdo_sync (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_d     (i_xtdo),
    .o_q     (tdo_sync)
  );

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  // Odd dividers round down
  logic [XTCK_DIV_W-1:0] cfg_div_raw;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [XTCK_DIV_W-1:0] cfg_div;
  logic [XTCK_DIV_W-1:0] cfg_sample_raw;
  logic [XTCK_DIV_W-1:0] cfg_sample;

  always_comb begin
    cfg_div_raw    = i_cfg_data[XCFG_DIV_LSB+:XTCK_DIV_W];
    cfg_sample_raw = i_cfg_data[XCFG_SAMPLE_LSB+:XTCK_DIV_W];
    cfg_div        = {cfg_div_raw[XTCK_DIV_W-1:1], 1'b0};
    if (cfg_div < DIV_MIN) begin
      cfg_div = DIV_MIN;
    end else if (cfg_div > DIV_MAX) begin
      cfg_div = DIV_MAX;
    end
    cfg_sample = cfg_sample_raw;
    if ((cfg_sample_raw == '0) || (cfg_sample_raw >= cfg_div)) begin
      cfg_sample = cfg_div - XTCK_DIV_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_r     <= DIV_MIN;
      sample_r  <= DIV_MIN - XTCK_DIV_W'(1);
      rise_at_r <= PERIOD_W'(XTCK_DIV_MIN / 2 - 1);
      end_at_r  <= PERIOD_W'(XTCK_DIV_MIN - 1);
    end else if (i_cfg_wr) begin
      div_r     <= cfg_div;
      sample_r  <= cfg_sample;
      rise_at_r <= PERIOD_W'(cfg_div[XTCK_DIV_W-1:1]) - PERIOD_W'(1);
      end_at_r  <= cfg_div - PERIOD_W'(1);
    end
  end

  assign o_div    = div_r;
  assign o_sample = sample_r;

  // ---------------------------------------------------------------------------
  // Period sequencer
  // ---------------------------------------------------------------------------
  assign period_end  = (cnt_r == end_at_r);
  assign o_bit_ready = !i_abort && ((state_r == XT_IDLE) || ((state_r == XT_PERIOD) && period_end));
  assign take_bit    = i_bit_valid && o_bit_ready;

  always_comb begin
    state_nxt     = state_r;
    cnt_nxt       = cnt_r + PERIOD_W'(1);
    trst_left_nxt = trst_left_r;
    smp_en_nxt    = smp_en_r;
    xtck_nxt      = xtck_r;
    xtms_nxt      = xtms_r;
    xtdi_nxt      = xtdi_r;
    xtrst_n_nxt   = xtrst_n_r;

    case (state_r)
      XT_IDLE: begin
        cnt_nxt = '0;
        if (i_trst_start && !i_abort) begin
          state_nxt     = XT_TRST;
          xtms_nxt      = 1'b1;
          xtrst_n_nxt   = 1'b0;
          trst_left_nxt = (i_trst_periods == '0) ? INSN_IMM_W'(1) : i_trst_periods;
        end
      end

      XT_PERIOD: begin
        if (cnt_r == rise_at_r) begin
          xtck_nxt = 1'b1;
        end
        if (period_end) begin
          xtck_nxt  = 1'b0;
          state_nxt = XT_IDLE;
          cnt_nxt   = '0;
        end
      end

      XT_TRST: begin
        if (i_abort) begin
          xtrst_n_nxt = 1'b1;
          state_nxt   = XT_IDLE;
          cnt_nxt     = '0;
        end else if (period_end) begin
          cnt_nxt       = '0;
          trst_left_nxt = trst_left_r - INSN_IMM_W'(1);
          if (trst_left_r == INSN_IMM_W'(1)) begin
            xtrst_n_nxt = 1'b1;
            state_nxt   = XT_TRST_TAIL;
          end
        end
      end

      XT_TRST_TAIL: begin
        if (i_abort || period_end) begin
          state_nxt = XT_IDLE;
          cnt_nxt   = '0;
        end
      end

      default: begin
        state_nxt = XT_IDLE;
      end
    endcase

    // A new bit starts cycle 0 of its period on the falling edge
    if (take_bit) begin
      state_nxt  = XT_PERIOD;
      cnt_nxt    = '0;
      xtck_nxt   = 1'b0;
      xtms_nxt   = i_bit.tms;
      xtdi_nxt   = i_bit.data;
      smp_en_nxt = i_bit.sample;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= XT_IDLE;
      cnt_r       <= '0;
      trst_left_r <= '0;
      smp_en_r    <= 1'b0;
      xtck_r      <= 1'b0;
      xtms_r      <= 1'b1;
      xtdi_r      <= 1'b1;
      xtrst_n_r   <= 1'b1;
      smp_valid_r <= 1'b0;
      smp_data_r  <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      cnt_r       <= cnt_nxt;
      trst_left_r <= trst_left_nxt;
      smp_en_r    <= smp_en_nxt;
      xtck_r      <= xtck_nxt;
      xtms_r      <= xtms_nxt;
      xtdi_r      <= xtdi_nxt;
      xtrst_n_r   <= xtrst_n_nxt;
      smp_valid_r <= (state_r == XT_PERIOD) && smp_en_r && (cnt_r == sample_r);
      smp_data_r  <= tdo_sync;
    end
  end

  assign o_smp_valid = smp_valid_r;
  assign o_smp_data  = smp_data_r;
  assign o_idle      = (state_r == XT_IDLE);
  assign o_xtck      = xtck_r;
  assign o_xtms      = xtms_r;
  assign o_xtdi      = xtdi_r;
  assign o_xtrst_n   = xtrst_n_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_div_even : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (div_r[0] == 1'b0) && (div_r >= DIV_MIN) && (div_r <= DIV_MAX));
  a_sample_in_period : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sample_r < div_r));
  a_cfg_when_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cfg_wr |-> (state_r == XT_IDLE));
  a_tck_low_when_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == XT_IDLE) |-> !xtck_r);
`endif

endmodule
