// =============================================================================
// kd_glb_regs.sv : global registers, interrupts, lock and BIST pass
// =============================================================================

module kd_glb_regs
  import kd_pkg::*;
  import kd_ctl_pkg::*;
#(
  parameter logic [IDCODE_MFR_W-1:0] MFR_ID = IDCODE_MFR_DEFAULT
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_por_rst_n,
  input  logic [INSTANCE_W-1:0]   i_instance,

  // Register-bus target
  input  logic                    i_reg_valid,
  /* verilator lint_off UNUSEDSIGNAL */ // master unused: no indirect windows here
  input  reg_req_t                i_reg_req,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                    o_reg_rsp_valid,
  output reg_rsp_t                o_reg_rsp,

  // Interrupts
  input  logic [IRQ_W-1:0]        i_irq_event,
  output logic                    o_irq,

  // Lifecycle and lock
  input  logic                    i_lc_valid,
  input  logic                    i_lc_unlocked,
  output logic                    o_lock,

  // BIST results
  input  logic [NUM_MBIST-1:0]    i_mbist_done,
  input  logic [NUM_MBIST-1:0]    i_mbist_fail,
  input  logic                    i_ict_done,
  input  logic                    i_ict_fail,
  input  logic                    i_fuse_boot_done,
  input  logic                    i_fuse_boot_error,
  output bist_status_t            o_bist_status
);

  // ===========================================================================
  // Request decode
  // ===========================================================================
  logic [REG_OFFSET_W-1:0] offset;
  logic                    wr;
  logic                    rd;
  logic [DATA_W-1:0]       wmask;

  assign offset = i_reg_req.addr[REG_OFFSET_W-1:0];
  assign wr     = i_reg_valid && i_reg_req.write;
  assign rd     = i_reg_valid && !i_reg_req.write;

  always_comb begin
    for (int unsigned b = 0; b < STRB_W; b++) begin
      wmask[b*8 +: 8] = {8{i_reg_req.wstrb[b]}};
    end
  end

  // ===========================================================================
  // Lock state, power-on reset only
  // ===========================================================================
  logic fuse_lock_r;
  logic fuse_lock_nxt;
  logic sw_lock_r;
  logic sw_lock_nxt;
  logic lc_first_r;
  logic lock_r;
  logic lock_wr;

  assign lock_wr = wr && (offset == GLB_LOCK) &&
                   i_reg_req.wdata[LOCK_SOFTWARE_BIT] && wmask[LOCK_SOFTWARE_BIT];

  always_comb begin
    fuse_lock_nxt = fuse_lock_r;
    if (i_lc_valid) begin
      if (!i_lc_unlocked) begin
        fuse_lock_nxt = 1'b1;
      end else if (lc_first_r) begin
        fuse_lock_nxt = 1'b0;
      end
    end
  end

  assign sw_lock_nxt = sw_lock_r || lock_wr;

  always_ff @(posedge i_clk) begin
    if (!i_por_rst_n) begin
      fuse_lock_r <= 1'b1;
      sw_lock_r   <= 1'b0;
      lc_first_r  <= 1'b1;
      lock_r      <= 1'b1;
    end else begin
      fuse_lock_r <= fuse_lock_nxt;
      sw_lock_r   <= sw_lock_nxt;
      lock_r      <= fuse_lock_nxt || sw_lock_nxt;
      if (i_lc_valid) begin
        lc_first_r <= 1'b0;
      end
    end
  end

  assign o_lock = lock_r;

  // ===========================================================================
  // Interrupts and BIST pass
  // ===========================================================================
  logic [IRQ_W-1:0]  irq_status_r;
  logic [IRQ_W-1:0]  irq_status_nxt;
  logic [IRQ_W-1:0]  irq_enable_r;
  logic              irq_r;
  bist_status_t      bist_r;
  bist_status_t      bist_nxt;

  // An event in the cycle of a clear wins
  always_comb begin
    irq_status_nxt = irq_status_r;
    if (wr && (offset == GLB_IRQ_STATUS)) begin
      irq_status_nxt = irq_status_r & ~(i_reg_req.wdata[IRQ_W-1:0] & wmask[IRQ_W-1:0]);
    end
    irq_status_nxt = irq_status_nxt | i_irq_event;
  end

  always_comb begin
    bist_nxt                = '0;
    bist_nxt.mbist_done     = i_mbist_done;
    bist_nxt.mbist_pass     = i_mbist_done & ~i_mbist_fail & ~{NUM_MBIST{i_fuse_boot_error}};
    bist_nxt.ict_done       = i_ict_done;
    bist_nxt.ict_pass       = i_ict_done && !i_ict_fail;
    bist_nxt.fuse_boot_done = i_fuse_boot_done;
    bist_nxt.fuse_boot_ok   = i_fuse_boot_done && !i_fuse_boot_error;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
      bist_r       <= '0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_r        <= |(irq_status_r & irq_enable_r) && !lock_r;
      bist_r       <= bist_nxt;
      if (wr && (offset == GLB_IRQ_ENABLE)) begin
        irq_enable_r <= (irq_enable_r & ~wmask[IRQ_W-1:0]) |
                        (i_reg_req.wdata[IRQ_W-1:0] & wmask[IRQ_W-1:0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BIST status for the TAP
  // ---------------------------------------------------------------------------
  // The TAP synchronizes each bit on its own. Its pass bits come one cycle
  // after the register view, and a done bit is 1 only while its pass bit
  // holds from the cycle before to the cycle after. A done bit then never
  // rises or falls within one cycle of a change of its pass bit, so a sample
  // with less than one cycle of skew reads done 0 or a whole pair.
  localparam int unsigned BIST_PAIRS = NUM_MBIST + 2;

  logic [BIST_PAIRS-1:0] pair_done_nxt;
  logic [BIST_PAIRS-1:0] pair_pass_nxt;
  logic [BIST_PAIRS-1:0] pair_done;
  logic [BIST_PAIRS-1:0] pair_pass;
  logic [BIST_PAIRS-1:0] bist_done_d_r;
  logic [BIST_PAIRS-1:0] bist_pass_d_r;
  logic [BIST_PAIRS-1:0] bist_tap_done_r;
  bist_status_t          tap_bist;

  assign pair_done_nxt = {bist_nxt.fuse_boot_done, bist_nxt.ict_done, bist_nxt.mbist_done};
  assign pair_pass_nxt = {bist_nxt.fuse_boot_ok, bist_nxt.ict_pass, bist_nxt.mbist_pass};
  assign pair_done     = {bist_r.fuse_boot_done, bist_r.ict_done, bist_r.mbist_done};
  assign pair_pass     = {bist_r.fuse_boot_ok, bist_r.ict_pass, bist_r.mbist_pass};

  // The delayed pass bits are the TAP's pass bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bist_done_d_r   <= '0;
      bist_pass_d_r   <= '0;
      bist_tap_done_r <= '0;
    end else begin
      bist_done_d_r   <= pair_done;
      bist_pass_d_r   <= pair_pass;
      bist_tap_done_r <= pair_done_nxt & pair_done & bist_done_d_r
                         & ~(pair_pass_nxt ^ pair_pass) & ~(pair_pass ^ bist_pass_d_r);
    end
  end

  always_comb begin
    tap_bist = '0;
    {tap_bist.fuse_boot_done, tap_bist.ict_done, tap_bist.mbist_done} = bist_tap_done_r;
    {tap_bist.fuse_boot_ok, tap_bist.ict_pass, tap_bist.mbist_pass}   = bist_pass_d_r;
  end

  assign o_irq         = irq_r;
  assign o_bist_status = tap_bist;

  // ===========================================================================
  // Read mux and answer
  // ===========================================================================
  logic              rsp_valid_r;
  reg_rsp_t          rsp_r;
  logic [DATA_W-1:0] rdata;
  logic              mapped;
  logic              writable;

  always_comb begin
    rdata    = '0;
    mapped   = 1'b1;
    writable = 1'b0;
    case (offset)
      GLB_ID:         rdata = idcode_value(i_instance, MFR_ID);
      GLB_INSTANCE:   rdata = DATA_W'(i_instance);
      GLB_LOCK: begin
        rdata[LOCK_EFFECTIVE_BIT] = lock_r;
        rdata[LOCK_SOFTWARE_BIT]  = sw_lock_r;
        rdata[LOCK_FUSE_BIT]      = fuse_lock_r;
        writable                  = 1'b1;
      end
      GLB_BIST_PASS:  rdata = DATA_W'(bist_r);
      GLB_IRQ_STATUS: begin
        rdata    = DATA_W'(irq_status_r);
        writable = 1'b1;
      end
      GLB_IRQ_ENABLE: begin
        rdata    = DATA_W'(irq_enable_r);
        writable = 1'b1;
      end
      GLB_IRQ_RAW:    rdata = DATA_W'(irq_status_r);
      default:        mapped = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      rsp_r       <= '0;
    end else begin
      rsp_valid_r <= i_reg_valid;
      if (i_reg_valid) begin
        rsp_r.error <= !mapped || (i_reg_req.write && !writable);
        rsp_r.rdata <= (rd && mapped) ? rdata : '0;
      end
    end
  end

  assign o_reg_rsp_valid = rsp_valid_r;
  assign o_reg_rsp       = rsp_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // The bus issues one request at a time, so one answer follows each
  a_one_request : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reg_valid |=> o_reg_rsp_valid && !i_reg_valid);

  a_lock_is_or : assert property (@(posedge i_clk) disable iff (!i_por_rst_n)
    o_lock == (fuse_lock_r || sw_lock_r));

  a_sw_lock_sticky : assert property (@(posedge i_clk) disable iff (!i_por_rst_n)
    sw_lock_r |=> sw_lock_r);

  // A TAP done bit is 0 in the cycle of a change of its pass bit and in the
  // cycle before, so a done bit that reads 1 has a pass bit that holds from
  // the cycle before to the cycle after
  for (genvar p = 0; p < BIST_PAIRS; p++) begin : g_pair_order
    a_done_beside_pass : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $changed(bist_pass_d_r[p]) |-> !bist_tap_done_r[p] && !$past(bist_tap_done_r[p]));
  end
`endif

endmodule
