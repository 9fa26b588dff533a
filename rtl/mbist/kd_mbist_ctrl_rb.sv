// =============================================================================
// kd_mbist_ctrl_rb.sv : March controller collar read-back
// =============================================================================

module kd_mbist_ctrl_rb (
  input  logic                                                              i_clk,
  input  logic                                                              i_rst_n,

  // Start from RB_SEL or from the injection port
  input  logic                                                              i_start,
  input  logic                                                              i_start_ext,
  input  kd_pkg::reg_master_e                                               i_master,
  input  logic [kd_pkg::DATA_W-1:0]                                         i_sel,
  output logic                                                              o_busy,
  output logic                                                              o_reg_done,

  // Collar returns
  input  logic [kd_pkg::COLLARS_PER_MBIST-1:0]                              i_mrb_valid,
  input  logic [kd_pkg::COLLARS_PER_MBIST-1:0][kd_pkg::RB_W-1:0]            i_mrb_data,

  // Results per register master and for the injection port
  output logic [kd_pkg::NUM_MASTERS-1:0][kd_pkg::DATA_W-1:0]                o_rb_sel,
  output logic [kd_pkg::NUM_MASTERS-1:0][kd_pkg::DATA_W-1:0]                o_rb_data,
  output logic                                                              o_ext_rb_valid,
  output logic [kd_pkg::DATA_W-1:0]                                         o_ext_rb_data
);

  import kd_pkg::*;
  import kd_mbist_pkg::*;

  localparam int unsigned BYTE_IDX_W = $clog2(RB_BYTES);

  logic                                 busy_r;
  logic                                 ext_r;
  reg_master_e                          master_r;
  logic [RB_TIMER_W-1:0]                timer_r;
  logic [BYTE_IDX_W-1:0]                byte_r;
  logic [DATA_W-1:0]                    word_r;
  logic [DATA_W-1:0]                    sel_r;
  logic                                 mrb_valid_r;
  logic [RB_W-1:0]                      mrb_data_r;
  logic [NUM_MASTERS-1:0][DATA_W-1:0]   rb_data_r;
  logic [NUM_MASTERS-1:0][DATA_W-1:0]   rb_sel_r;
  logic                                 ext_rb_valid_r;
  logic [DATA_W-1:0]                    ext_rb_data_r;

  logic [RB_W-1:0]                      mrb_or;
  logic [DATA_W-1:0]                    word_full;
  logic                                 timeout;
  logic                                 complete;

  // Collars not answering hold their bytes at zero
  always_comb begin
    mrb_or = '0;
    for (int k = 0; k < COLLARS_PER_MBIST; k++) begin
      mrb_or = mrb_or | i_mrb_data[k];
    end
  end

  always_comb begin
    word_full = word_r;
    word_full[RB_W*byte_r+:RB_W] = mrb_data_r;
  end

  assign timeout  = busy_r && (timer_r == RB_TIMER_W'(RB_TIMEOUT));
  assign complete = busy_r && ((mrb_valid_r && (byte_r == BYTE_IDX_W'(RB_BYTES - 1))) || timeout);

  // ===========================================================================
  // Byte collection
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mrb_valid_r    <= 1'b0;
      mrb_data_r     <= '0;
      busy_r         <= 1'b0;
      ext_r          <= 1'b0;
      master_r       <= MASTER_APB;
      timer_r        <= '0;
      byte_r         <= '0;
      word_r         <= '0;
      sel_r          <= '0;
      rb_data_r      <= '0;
      rb_sel_r       <= '0;
      ext_rb_valid_r <= 1'b0;
      ext_rb_data_r  <= '0;
    end else begin
      mrb_valid_r    <= |i_mrb_valid;
      mrb_data_r     <= mrb_or;
      ext_rb_valid_r <= 1'b0;

      if (i_start || i_start_ext) begin
        busy_r   <= 1'b1;
        ext_r    <= !i_start;
        master_r <= i_master;
        timer_r  <= '0;
        byte_r   <= '0;
        word_r   <= '0;
        sel_r    <= i_sel;
      end else if (busy_r) begin
        timer_r <= timer_r + RB_TIMER_W'(1);
        if (mrb_valid_r) begin
          word_r <= word_full;
          byte_r <= byte_r + BYTE_IDX_W'(1);
        end
        if (complete) begin
          busy_r <= 1'b0;
          if (ext_r) begin
            ext_rb_valid_r <= 1'b1;
            ext_rb_data_r  <= timeout ? '0 : word_full;
          end else begin
            rb_data_r[master_r] <= timeout ? '0 : word_full;
            rb_sel_r[master_r]  <= sel_r | (DATA_W'(timeout) << RBSEL_TIMEOUT_BIT);
          end
        end
      end
    end
  end

  assign o_busy         = busy_r;
  assign o_reg_done     = complete && !ext_r;
  assign o_rb_sel       = rb_sel_r;
  assign o_rb_data      = rb_data_r;
  assign o_ext_rb_valid = ext_rb_valid_r;
  assign o_ext_rb_data  = ext_rb_data_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rb_one_at_a_time : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_start || i_start_ext) |-> !busy_r && !(i_start && i_start_ext));
  a_rb_completes : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r |-> (timer_r <= RB_TIMER_W'(RB_TIMEOUT)));
`endif

endmodule
