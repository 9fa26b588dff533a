// =============================================================================
// kd_ict_regs.sv : interconnect test registers and result windows
// =============================================================================

module kd_ict_regs
  import kd_pkg::*;
  import kd_ict_pkg::*;
(
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,
  input  logic                                         i_lock,

  // Register slave
  input  logic                                         i_reg_valid,
  input  reg_req_t                                     i_reg_req,
  output logic                                         o_reg_rsp_valid,
  output reg_rsp_t                                     o_reg_rsp,

  // Engine
  output ict_cfg_t                                     o_cfg,
  output logic                                         o_start,
  output logic                                         o_abort,
  output logic                                         o_sched_run,
  input  ict_result_t                                  i_result,
  output logic                                         o_lane_rd,
  output logic [D2D_LANE_W-1:0]                        o_lane_rd_lane,
  input  logic [ICT_CODE_W-1:0]                        i_lane_rd_code,
  input  logic [ICT_CODE_W-1:0]                        i_lane_rd_resp,
  output logic [ICT_ENTRY_W-1:0]                       o_res_rd_idx,
  input  logic                                         i_res_rd_valid,
  input  ict_entry_t                                   i_res_rd_entry,
  input  logic [D2D_SPARE_LANES-1:0]                   i_remap_valid,
  input  logic [D2D_SPARE_LANES-1:0][D2D_LANE_W-1:0]   i_remap_lane,
  input  logic                                         i_run_end,

  // BIST scheduler
  input  logic                                         i_sched_start_valid,
  output logic                                         o_sched_start_ready,
  input  logic                                         i_sched_abort,
  output logic                                         o_sched_end,
  output eng_end_e                                     o_sched_end_result,
  input  logic                                         i_sched_own
);

  typedef enum logic [1:0] {
    WIN_NONE,
    WIN_RES_DATA,
    WIN_RES_AUX,
    WIN_LANE_DATA
  } win_e;

  // ===========================================================================
  // Registers
  // ===========================================================================
  ict_cfg_t                                  cfg_r;
  logic [NUM_MASTERS-1:0][ICT_ENTRY_W-1:0]   res_addr_r;
  logic [NUM_MASTERS-1:0][D2D_LANE_W-1:0]    lane_addr_r;
  logic                                      start_r;
  logic                                      abort_r;
  logic                                      sched_ready_r;
  logic                                      sched_run_r;
  logic                                      rsp_valid_r;
  reg_rsp_t                                  rsp_r;
  win_e                                      win_r;

  logic [REG_OFFSET_W-1:0]                   offset;
  logic [MASTER_W-1:0]                       master;
  logic                                      master_ok;
  logic                                      busy;
  logic                                      sched_take;
  logic                                      sched_abort;
  logic [ICT_ENTRY_W-1:0]                    res_addr;
  logic [D2D_LANE_W-1:0]                     lane_addr;
  logic [DATA_W-1:0]                         wdata;
  logic [ICT_N_W-1:0]                        wr_n;
  logic [ICT_S_W:0]                          wr_s;
  logic [ICT_SETTLE_W-1:0]                   wr_settle;
  logic [D2D_LANE_W-1:0]                     wr_lane;
  logic [ICT_SPARE_IDX_W-1:0]                remap_idx;
  logic                                      remap_hit;

  // Byte strobes are ignored: every write is a whole word
  logic unused_strb;
  assign unused_strb = ^i_reg_req.wstrb;

  assign offset    = i_reg_req.addr[REG_OFFSET_W-1:0];
  assign master    = i_reg_req.master;
  assign master_ok = (master < MASTER_W'(NUM_MASTERS));
  assign busy      = i_result.busy || start_r || sched_take;
  assign wdata     = i_reg_req.wdata;
  assign wr_n      = wdata[ICT_CFG_N_LSB+:ICT_N_W];
  assign wr_s      = wdata[ICT_CFG_S_LSB+:ICT_S_W+1];
  assign wr_settle = wdata[ICT_SETTLE_W-1:0];
  assign wr_lane   = wdata[D2D_LANE_W-1:0];
  assign res_addr  = master_ok ? res_addr_r[master] : '0;
  assign lane_addr = master_ok ? lane_addr_r[master] : '0;
  assign remap_idx = offset[ICT_SPARE_IDX_W+1:2];
  assign remap_hit = (offset >= ICT_REMAP0) && (offset <= ICT_REMAP_END)
                     && (offset[1:0] == 2'b00);

  // Window reads go straight to the engine; data returns next cycle
  assign o_res_rd_idx   = res_addr;
  assign o_lane_rd      = i_reg_valid && !i_reg_req.write && master_ok && !busy
                          && (offset == ICT_LANE_DATA);
  assign o_lane_rd_lane = lane_addr;

  // ===========================================================================
  // Decode
  // ===========================================================================
  logic                 rsp_now;
  logic                 err;
  logic [DATA_W-1:0]    rdata;
  win_e                 win_nxt;
  logic                 start_nxt;
  logic                 abort_nxt;
  logic                 cfg_we;
  logic                 settle_we;
  logic                 res_addr_we;
  logic                 lane_addr_we;
  logic                 res_inc;
  logic                 lane_inc;

  always_comb begin
    rsp_now      = i_reg_valid;
    err          = 1'b0;
    rdata        = '0;
    win_nxt      = WIN_NONE;
    start_nxt    = 1'b0;
    abort_nxt    = 1'b0;
    cfg_we       = 1'b0;
    settle_we    = 1'b0;
    res_addr_we  = 1'b0;
    lane_addr_we = 1'b0;
    res_inc      = 1'b0;
    lane_inc     = 1'b0;

    if (remap_hit) begin
      err   = i_reg_req.write;
      rdata[ICT_REMAP_VALID_BIT]  = i_remap_valid[remap_idx];
      rdata[D2D_LANE_W-1:0]       = i_remap_lane[remap_idx];
    end else begin
      unique case (offset)
        ICT_CTRL: begin
          if (!i_reg_req.write) begin
            err = 1'b1;
          end else if (i_sched_own &&
                       (wdata[ICT_CTRL_START_BIT] || wdata[ICT_CTRL_ABORT_BIT])) begin
            err = 1'b1;
          end else if (busy) begin
            err       = !wdata[ICT_CTRL_ABORT_BIT];
            abort_nxt = wdata[ICT_CTRL_ABORT_BIT];
          end else if (!wdata[ICT_CTRL_ABORT_BIT] && wdata[ICT_CTRL_START_BIT]) begin
            err       = i_lock;
            start_nxt = !i_lock;
          end
        end
        ICT_STATUS: begin
          err = i_reg_req.write;
          rdata[ICT_ST_BUSY_BIT]     = i_result.busy;
          rdata[ICT_ST_DONE_BIT]     = i_result.done;
          rdata[ICT_ST_FAIL_BIT]     = i_result.fail;
          rdata[ICT_ST_TOO_MANY_BIT] = i_result.too_many;
          rdata[ICT_ST_UNREP_BIT]    = i_result.unrepairable;
          rdata[ICT_ST_ABORTED_BIT]  = i_result.aborted;
        end
        ICT_CONFIG: begin
          if (i_reg_req.write) begin
            err    = busy || (wr_n < ICT_N_W'(ICT_N_MIN))
                     || (wr_n > ICT_N_W'(D2D_FUNC_LANES))
                     || (wr_s > (ICT_S_W + 1)'(D2D_SPARE_LANES));
            cfg_we = !err;
          end
          rdata[ICT_CFG_N_LSB+:ICT_N_W] = cfg_r.n;
          rdata[ICT_CFG_S_LSB+:ICT_S_W] = cfg_r.s;
          rdata[ICT_CFG_DOM_BIT]        = cfg_r.dom;
          rdata[ICT_CFG_OPEN_BIT]       = cfg_r.open_value;
        end
        ICT_SETTLE: begin
          if (i_reg_req.write) begin
            err       = busy || (wr_settle < ICT_SETTLE_W'(ICT_SETTLE_MIN));
            settle_we = !err;
          end
          rdata[ICT_SETTLE_W-1:0] = cfg_r.settle;
        end
        ICT_VECTORS: begin
          err = i_reg_req.write;
          rdata[ICT_VEC_W-1:0] = i_result.vectors;
        end
        ICT_P: begin
          err = i_reg_req.write;
          rdata[ICT_P_W-1:0] = i_result.p;
        end
        ICT_GROUPS: begin
          err = i_reg_req.write;
          rdata[ICT_CNT_W-1:0] = i_result.groups;
        end
        ICT_KMAX: begin
          err = i_reg_req.write;
          rdata[ICT_CNT_W-1:0] = i_result.kmax;
        end
        ICT_COUNTS: begin
          err = i_reg_req.write;
          rdata[ICT_CNT_FAULTY_LSB+:ICT_CNT_W] = i_result.faulty;
          rdata[ICT_CNT_SHORTS_LSB+:ICT_CNT_W] = i_result.shorts;
          rdata[ICT_CNT_OPENS_LSB+:ICT_CNT_W]  = i_result.opens;
          rdata[ICT_CNT_UNCL_LSB+:ICT_CNT_W]   = i_result.uncl;
        end
        ICT_RES_ADDR: begin
          err         = !master_ok;
          res_addr_we = i_reg_req.write && master_ok;
          rdata[ICT_ENTRY_W-1:0] = res_addr;
        end
        ICT_RES_DATA, ICT_RES_AUX: begin
          err = i_reg_req.write || !master_ok || busy;
          if (!err) begin
            rsp_now = 1'b0;
            win_nxt = (offset == ICT_RES_DATA) ? WIN_RES_DATA : WIN_RES_AUX;
            res_inc = (offset == ICT_RES_DATA);
          end
        end
        ICT_LANE_ADDR: begin
          err = !master_ok
                || (i_reg_req.write && (wr_lane >= D2D_LANE_W'(D2D_LANES)));
          lane_addr_we = i_reg_req.write && !err;
          rdata[D2D_LANE_W-1:0] = lane_addr;
        end
        ICT_LANE_DATA: begin
          err = i_reg_req.write || !master_ok || busy;
          if (!err) begin
            rsp_now  = 1'b0;
            win_nxt  = WIN_LANE_DATA;
            lane_inc = 1'b1;
          end
        end
        default: err = 1'b1;
      endcase
    end

    if (!i_reg_valid) begin
      rsp_now      = 1'b0;
      win_nxt      = WIN_NONE;
      start_nxt    = 1'b0;
      abort_nxt    = 1'b0;
      cfg_we       = 1'b0;
      settle_we    = 1'b0;
      res_addr_we  = 1'b0;
      lane_addr_we = 1'b0;
      res_inc      = 1'b0;
      lane_inc     = 1'b0;
    end
  end

  // ===========================================================================
  // Scheduler start, abort and end report
  // ===========================================================================
  // Ready is a flop, cut by the lock in the same cycle
  assign sched_take          = i_sched_start_valid && o_sched_start_ready;
  assign sched_abort         = i_sched_abort && (sched_run_r || sched_take);
  assign o_sched_start_ready = sched_ready_r && !i_lock;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sched_ready_r <= 1'b0;
      sched_run_r   <= 1'b0;
    end else begin
      sched_ready_r <= !i_result.busy && !start_r && !start_nxt && !sched_take;
      if (sched_take) begin
        sched_run_r <= 1'b1;
      end else if (i_run_end) begin
        sched_run_r <= 1'b0;
      end
    end
  end

  assign o_sched_run        = sched_run_r;
  assign o_sched_end        = i_run_end && sched_run_r;
  assign o_sched_end_result = i_result.aborted ? ENG_ABORTED
                                               : (i_result.fail ? ENG_FAIL : ENG_PASS);

  // ===========================================================================
  // State update and answers
  // ===========================================================================
  logic [DATA_W-1:0] win_data;

  always_comb begin
    win_data = '0;
    unique case (win_r)
      WIN_RES_DATA: begin
        win_data[ICT_RES_LANE_LSB+:D2D_LANE_W]   = i_res_rd_entry.lane;
        win_data[ICT_RES_KIND_LSB+:2]            = i_res_rd_entry.kind;
        win_data[ICT_RES_SHORT_LSB+:ICT_ENTRY_W] = i_res_rd_entry.short_id;
        win_data[ICT_RES_LEVEL_BIT]              = i_res_rd_entry.level;
        win_data[ICT_RES_STUCK_BIT]              = (i_res_rd_entry.kind == KIND_OPEN)
                                                   && (i_res_rd_entry.level != cfg_r.open_value);
        win_data[ICT_RES_VALID_BIT]              = i_res_rd_valid;
      end
      WIN_RES_AUX: begin
        win_data[ICT_AUX_RESP_LSB+:ICT_CODE_W]    = i_res_rd_entry.resp;
        win_data[ICT_AUX_GROUP_LSB+:ICT_ENTRY_W]  = i_res_rd_entry.group;
        win_data[ICT_AUX_MEMBER_LSB+:ICT_ENTRY_W] = i_res_rd_entry.member;
      end
      WIN_LANE_DATA: begin
        win_data[ICT_LD_CODE_LSB+:ICT_CODE_W] = i_lane_rd_code;
        win_data[ICT_LD_RESP_LSB+:ICT_CODE_W] = i_lane_rd_resp;
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r.n          <= ICT_N_W'(ICT_N_RST);
      cfg_r.s          <= '0;
      cfg_r.dom        <= DOM_WIRED_OR;
      cfg_r.open_value <= 1'b0;
      cfg_r.settle     <= ICT_SETTLE_W'(ICT_SETTLE_RST);
      res_addr_r       <= '0;
      lane_addr_r      <= '0;
      start_r          <= 1'b0;
      abort_r          <= 1'b0;
      rsp_valid_r      <= 1'b0;
      rsp_r            <= '0;
      win_r            <= WIN_NONE;
    end else begin
      start_r     <= start_nxt || sched_take;
      // An abort that meets the start pulse waits one cycle for the run to begin
      abort_r     <= abort_nxt || sched_abort || (abort_r && start_r);
      win_r       <= win_nxt;
      rsp_valid_r <= rsp_now || (win_r != WIN_NONE);

      if (rsp_now) begin
        rsp_r.rdata <= err ? '0 : rdata;
        rsp_r.error <= err;
      end else if (win_r != WIN_NONE) begin
        rsp_r.rdata <= win_data;
        rsp_r.error <= 1'b0;
      end

      if (cfg_we) begin
        cfg_r.n          <= wr_n;
        cfg_r.s          <= wr_s[ICT_S_W-1:0];
        cfg_r.dom        <= ict_dom_e'(wdata[ICT_CFG_DOM_BIT]);
        cfg_r.open_value <= wdata[ICT_CFG_OPEN_BIT];
      end
      if (settle_we) begin
        cfg_r.settle <= wr_settle;
      end
      if (res_addr_we) begin
        res_addr_r[master] <= wdata[ICT_ENTRY_W-1:0];
      end
      if (res_inc) begin
        res_addr_r[master] <= res_addr + ICT_ENTRY_W'(1);
      end
      if (lane_addr_we) begin
        lane_addr_r[master] <= wr_lane;
      end
      if (lane_inc) begin
        lane_addr_r[master] <= (lane_addr == D2D_LANE_W'(D2D_LANES - 1))
                               ? '0 : lane_addr + D2D_LANE_W'(1);
      end
    end
  end

  assign o_reg_rsp_valid = rsp_valid_r;
  assign o_reg_rsp       = rsp_r;
  assign o_cfg           = cfg_r;
  assign o_start         = start_r;
  assign o_abort         = abort_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_answer : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (win_r != WIN_NONE) |-> !i_reg_valid);
  a_no_start_busy : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_start |-> !i_result.busy);

  // Scheduler handshake
  a_sched_take_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sched_take |-> !i_result.busy && !start_r && !sched_run_r);
  a_sched_take_unlocked : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sched_take |-> !i_lock);
  a_sched_take_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sched_take |-> !start_nxt);
  a_sched_end_owned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sched_end |-> sched_run_r && !sched_take);
  a_sched_one_end : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sched_end |=> !sched_run_r && !o_sched_end);
  a_sched_run_busy : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sched_run_r |-> i_result.busy || start_r || i_run_end);
  a_owned_refused : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_reg_valid && i_sched_own) |=> !start_r || $past(sched_take));
`endif

endmodule
