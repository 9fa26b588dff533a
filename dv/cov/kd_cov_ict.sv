// =============================================================================
// kd_cov_ict.sv : interconnect diagnosis (A2) cover points
// =============================================================================

module kd_cov_ict
  import kd_pkg::*;
  import kd_ict_pkg::*;
(
  input  logic         i_clk,
  input  logic         i_rst_n,
  input  logic         i_start,
  input  ict_cfg_t     i_cfg,
  input  ict_result_t  i_result
);

  logic  done_r;

  covergroup cg_ict_start;
    cp_n: coverpoint i_cfg.n {
      bins n2   = {2};
      bins n512 = {D2D_FUNC_LANES};
    }
    cp_s: coverpoint i_cfg.s {
      bins s0  = {0};
      bins s16 = {D2D_SPARE_LANES};
    }
    cp_dom: coverpoint i_cfg.dom {
      bins wired_or  = {DOM_WIRED_OR};
      bins wired_and = {DOM_WIRED_AND};
    }
    cp_open: coverpoint i_cfg.open_value {
      bins reads_0 = {1'b0};
      bins reads_1 = {1'b1};
    }
  endgroup

  cg_ict_start cg_ict_start_inst = new();

  always @(posedge i_clk) begin
    if (i_rst_n && i_start) begin
      cg_ict_start_inst.sample();
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= i_result.done;
    end
  end

  // Outcomes of a finished run
  c_ict_pass: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_result.done && !done_r && !i_result.aborted && (i_result.faulty == '0));
  c_ict_short: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_result.done && !done_r && !i_result.aborted && (i_result.shorts != '0));
  c_ict_short_wired_or: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_result.done && !done_r && !i_result.aborted && (i_result.shorts != '0)
    && (i_cfg.dom == DOM_WIRED_OR));
  c_ict_short_wired_and: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_result.done && !done_r && !i_result.aborted && (i_result.shorts != '0)
    && (i_cfg.dom == DOM_WIRED_AND));
  c_ict_open: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_result.done && !done_r && !i_result.aborted && (i_result.opens != '0));
  c_ict_short_and_open: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_result.done && !done_r && !i_result.aborted && (i_result.shorts != '0)
    && (i_result.opens != '0));
  c_ict_unclassified: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_result.done && !done_r && !i_result.aborted && (i_result.uncl != '0));
  c_ict_one_group: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_result.done && !done_r && !i_result.aborted && (i_result.groups == ICT_CNT_W'(1)));
  c_ict_too_many: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_result.done && !done_r && i_result.too_many);
  c_ict_unrepairable: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_result.done && !done_r && i_result.unrepairable);
  // An abort sets aborted without done
  c_ict_aborted: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    $rose(i_result.aborted));

endmodule

bind kd_ict kd_cov_ict u_cov_ict (
  .i_clk    (i_clk),
  .i_rst_n  (i_rst_n),
  .i_start  (start),
  .i_cfg    (cfg),
  .i_result (result)
);
