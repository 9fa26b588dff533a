// =============================================================================
// kd_mbist_ctrl_seq.sv : March element, address and operation sequencer
// =============================================================================

module kd_mbist_ctrl_seq (
  input  logic                                                     i_clk,
  input  logic                                                     i_rst_n,

  // Run configuration, stable while active
  input  kd_mbist_pkg::ucode_t [kd_pkg::MARCH_ELEMENTS-1:0]        i_ucode,
  input  logic [kd_mbist_pkg::ELEM_IDX_W-1:0]                      i_last_elem,
  input  logic [kd_pkg::MEM_ADDR_W-1:0]                            i_last_addr,

  input  logic                                                     i_begin,
  input  logic                                                     i_abort,

  // One operation per cycle while valid
  output logic                                                     o_valid,
  output logic                                                     o_last,
  output logic                                                     o_read,
  output logic                                                     o_invert,
  output logic [kd_pkg::MEM_ADDR_W-1:0]                            o_addr,
  output logic [kd_mbist_pkg::ELEM_IDX_W-1:0]                      o_elem,
  output logic [kd_mbist_pkg::OP_IDX_W-1:0]                        o_op
);

  import kd_pkg::*;
  import kd_mbist_pkg::*;

  logic                    active_r;
  logic [ELEM_IDX_W-1:0]   elem_r;
  logic [OP_IDX_W-1:0]     op_r;
  logic [MEM_ADDR_W-1:0]   addr_r;
  logic [MEM_ADDR_W-1:0]   left_r;
  ucode_t                  cur_r;
  ucode_t                  next_r;
  march_op_e               op_code;
  logic                    last_op;
  logic                    last_addr;
  logic                    last_elem;

  function automatic logic [MEM_ADDR_W-1:0] first_addr(input march_order_e order,
                                                      input logic [MEM_ADDR_W-1:0] last);
    return (order == ORDER_DOWN) ? last : '0;
  endfunction

  assign op_code   = cur_r.ops[op_r];
  assign last_op   = (op_r == cur_r.last_op);
  assign last_addr = (left_r == '0);
  assign last_elem = (elem_r == i_last_elem);

  // ===========================================================================
  // Sweep
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      elem_r   <= '0;
      op_r     <= '0;
      addr_r   <= '0;
      left_r   <= '0;
      cur_r    <= '0;
      next_r   <= '0;
    end else begin
      // Next element prefetch; an element lasts at least 64 cycles
      next_r <= i_ucode[elem_r + ELEM_IDX_W'(1)];

      if (i_abort) begin
        active_r <= 1'b0;
      end else if (i_begin) begin
        active_r <= 1'b1;
        elem_r   <= '0;
        op_r     <= '0;
        cur_r    <= i_ucode[0];
        addr_r   <= first_addr(i_ucode[0].order, i_last_addr);
        left_r   <= i_last_addr;
      end else if (active_r) begin
        if (!last_op) begin
          op_r <= op_r + OP_IDX_W'(1);
        end else begin
          op_r <= '0;
          if (!last_addr) begin
            left_r <= left_r - MEM_ADDR_W'(1);
            addr_r <= (cur_r.order == ORDER_DOWN) ? addr_r - MEM_ADDR_W'(1)
                                                  : addr_r + MEM_ADDR_W'(1);
          end else if (!last_elem) begin
            elem_r <= elem_r + ELEM_IDX_W'(1);
            cur_r  <= next_r;
            addr_r <= first_addr(next_r.order, i_last_addr);
            left_r <= i_last_addr;
          end else begin
            active_r <= 1'b0;
          end
        end
      end
    end
  end

  assign o_valid  = active_r;
  assign o_last   = active_r && last_op && last_addr && last_elem;
  assign o_read   = (op_code == MOP_R0) || (op_code == MOP_R1);
  assign o_invert = (op_code == MOP_W1) || (op_code == MOP_R1);
  assign o_addr   = addr_r;
  assign o_elem   = elem_r;
  assign o_op     = op_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_begin_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_begin |-> !active_r);
  a_addr_in_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r |-> (addr_r <= i_last_addr));
`endif

endmodule
