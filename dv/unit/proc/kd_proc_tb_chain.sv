// =============================================================================
// kd_proc_tb_chain.sv : clock-enabled scan chain model for chain ports
// =============================================================================

module kd_proc_tb_chain #(
  parameter int unsigned MAX_LEN = 1024
) (
  input  logic i_clk,
  input  logic i_si,
  input  logic i_se,
  input  logic i_ce,
  output logic o_so
);

  // Position 0 is next to scan out; capture inverts every flop
  int unsigned  len;
  logic [MAX_LEN-1:0] flops;
  int unsigned  captures;
  int unsigned  shifts;

  initial begin
    len      = 1;
    flops    = '0;
    captures = 0;
    shifts   = 0;
  end

  always @(posedge i_clk) begin
    if (i_ce) begin
      if (i_se) begin
        flops <= flops >> 1;
        flops[len-1] <= i_si;
        shifts <= shifts + 1;
      end else begin
        for (int unsigned i = 0; i < MAX_LEN; i++) begin
          if (i < len) flops[i] <= ~flops[i];
        end
        captures <= captures + 1;
      end
    end
  end

  assign o_so = flops[0];

endmodule
