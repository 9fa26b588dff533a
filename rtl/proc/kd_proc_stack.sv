// =============================================================================
// kd_proc_stack.sv : hardware loop stack and call stack
// =============================================================================

module kd_proc_stack
  import kd_pkg::*;
  import kd_proc_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_clear,

  // Loops
  input  logic                   i_loop_push,
  input  logic [PC_W-1:0]        i_loop_start,
  input  logic [DATA_W-1:0]      i_loop_count,
  input  logic                   i_loop_dec,
  input  logic                   i_loop_pop,
  output logic [LOOP_PTR_W-1:0]  o_loop_depth,
  output logic [PC_W-1:0]        o_loop_start,
  output logic                   o_loop_last,

  // Calls
  input  logic                   i_call_push,
  input  logic [PC_W-1:0]        i_call_pc,
  input  logic                   i_call_pop,
  output logic [CALL_PTR_W-1:0]  o_call_depth,
  output logic [PC_W-1:0]        o_call_pc
);

  localparam int unsigned LOOP_IDX_W = $clog2(LOOP_DEPTH);
  localparam int unsigned CALL_IDX_W = $clog2(CALL_DEPTH);

  logic [LOOP_DEPTH-1:0][PC_W-1:0]   loop_start_r;
  logic [LOOP_DEPTH-1:0][DATA_W-1:0] loop_cnt_r;
  logic [LOOP_PTR_W-1:0]             loop_depth_r;
  logic [CALL_DEPTH-1:0][PC_W-1:0]   call_r;
  logic [CALL_PTR_W-1:0]             call_depth_r;
  logic [LOOP_IDX_W-1:0]             loop_push_idx;
  logic [LOOP_IDX_W-1:0]             loop_top_idx;
  logic [CALL_IDX_W-1:0]             call_push_idx;
  logic [CALL_IDX_W-1:0]             call_top_idx;

  assign loop_push_idx = loop_depth_r[LOOP_IDX_W-1:0];
  assign loop_top_idx  = loop_push_idx - LOOP_IDX_W'(1);
  assign call_push_idx = call_depth_r[CALL_IDX_W-1:0];
  assign call_top_idx  = call_push_idx - CALL_IDX_W'(1);

  // Remaining repeats, so zero means the body runs its last time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loop_start_r <= '0;
      loop_cnt_r   <= '0;
      loop_depth_r <= '0;
      call_r       <= '0;
      call_depth_r <= '0;
    end else if (i_clear) begin
      loop_depth_r <= '0;
      call_depth_r <= '0;
    end else begin
      if (i_loop_push) begin
        loop_start_r[loop_push_idx] <= i_loop_start;
        loop_cnt_r[loop_push_idx]   <= i_loop_count;
        loop_depth_r                <= loop_depth_r + LOOP_PTR_W'(1);
      end else if (i_loop_dec) begin
        loop_cnt_r[loop_top_idx] <= loop_cnt_r[loop_top_idx] - DATA_W'(1);
      end else if (i_loop_pop) begin
        loop_depth_r <= loop_depth_r - LOOP_PTR_W'(1);
      end

      if (i_call_push) begin
        call_r[call_push_idx] <= i_call_pc;
        call_depth_r          <= call_depth_r + CALL_PTR_W'(1);
      end else if (i_call_pop) begin
        call_depth_r <= call_depth_r - CALL_PTR_W'(1);
      end
    end
  end

  assign o_loop_depth = loop_depth_r;
  assign o_loop_start = loop_start_r[loop_top_idx];
  assign o_loop_last  = (loop_cnt_r[loop_top_idx] == '0);
  assign o_call_depth = call_depth_r;
  assign o_call_pc    = call_r[call_top_idx];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_loop_bounds : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (loop_depth_r <= LOOP_PTR_W'(LOOP_DEPTH)) &&
    !(i_loop_push && (loop_depth_r == LOOP_PTR_W'(LOOP_DEPTH))) &&
    !((i_loop_dec || i_loop_pop) && (loop_depth_r == '0)));
  a_call_bounds : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (call_depth_r <= CALL_PTR_W'(CALL_DEPTH)) &&
    !(i_call_push && (call_depth_r == CALL_PTR_W'(CALL_DEPTH))) &&
    !(i_call_pop && (call_depth_r == '0)));
`endif

endmodule
