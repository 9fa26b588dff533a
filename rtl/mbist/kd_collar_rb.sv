// =============================================================================
// kd_collar_rb.sv : collar read-back word to byte serializer
// =============================================================================

module kd_collar_rb (
  input  logic                      i_clk,
  input  logic                      i_rst_n,

  input  logic                      i_req,
  input  logic [kd_pkg::DATA_W-1:0] i_word,

  output logic                      o_rb_valid,
  output logic [kd_pkg::RB_W-1:0]   o_rb_data
);

  import kd_pkg::*;

  localparam int unsigned BYTE_IDX_W = $clog2(RB_BYTES);

  logic [DATA_W-1:0]     word_r;
  logic                  busy_r;
  logic [BYTE_IDX_W-1:0] byte_r;
  logic                  valid_r;
  logic [RB_W-1:0]       data_r;

  // Byte sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r  <= '0;
      busy_r  <= 1'b0;
      byte_r  <= '0;
      valid_r <= 1'b0;
      data_r  <= '0;
    end else begin
      valid_r <= 1'b0;
      data_r  <= '0;
      if (i_req) begin
        word_r <= i_word;
        busy_r <= 1'b1;
        byte_r <= '0;
      end else if (busy_r) begin
        valid_r <= 1'b1;
        data_r  <= word_r[RB_W*byte_r+:RB_W];
        byte_r  <= byte_r + BYTE_IDX_W'(1);
        if (byte_r == BYTE_IDX_W'(RB_BYTES - 1)) begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  assign o_rb_valid = valid_r;
  assign o_rb_data  = data_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_idle_zero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_rb_valid |-> (o_rb_data == '0));
`endif

endmodule
