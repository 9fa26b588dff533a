// =============================================================================
// kd_ict_codegen.sv : constant-weight codes in decreasing order
// =============================================================================

module kd_ict_codegen
  import kd_pkg::*;
  import kd_ict_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_load,
  input  logic [ICT_P_W-1:0]     i_p,
  input  logic                   i_advance,
  output logic [ICT_CODE_W-1:0]  o_code
);

  localparam int unsigned SHIFT_W = $clog2(ICT_CODE_W + 2);

  logic [ICT_CODE_W-1:0] code_r;
  logic [ICT_CODE_W-1:0] first_code;
  logic [ICT_CODE_W-1:0] p_mask;
  logic [ICT_CODE_W-1:0] comp;
  logic [ICT_CODE_W-1:0] low_bit;
  logic [ICT_CODE_W-1:0] ripple;
  logic [ICT_CODE_W-1:0] ones;
  logic [ICT_CODE_W-1:0] succ;
  logic [SHIFT_W-1:0]    low_pos;
  logic [ICT_P_W-1:0]    weight;
  logic [ICT_P_W-1:0]    zeros;

  // ---------------------------------------------------------------------------
  // First code: floor(p/2) ones, then zeros
  // ---------------------------------------------------------------------------
  assign weight     = i_p >> 1;
  assign zeros      = i_p - weight;
  assign p_mask     = ~({ICT_CODE_W{1'b1}} << i_p);
  assign first_code = ~({ICT_CODE_W{1'b1}} << weight) << zeros;

  // ---------------------------------------------------------------------------
  // Successor
  // ---------------------------------------------------------------------------
  // The next smaller word of equal weight is the complement of the next
  // larger word of the complement (Gosper's step). The divide by the lowest
  // set bit becomes a shift by its position.
  always_comb begin
    comp    = ~code_r & p_mask;
    low_bit = comp & (~comp + ICT_CODE_W'(1));
    low_pos = '0;
    for (int b = ICT_CODE_W - 1; b >= 0; b--) begin
      if (comp[b]) begin
        low_pos = SHIFT_W'(b);
      end
    end
    ripple = comp + low_bit;
    ones   = (comp ^ ripple) >> (low_pos + SHIFT_W'(2));
    succ   = ~(ripple | ones) & p_mask;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r <= '0;
    end else if (i_load) begin
      code_r <= first_code & p_mask;
    end else if (i_advance) begin
      code_r <= succ;
    end
  end

  assign o_code = code_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Past the last code the successor is meaningless and never used
  logic [ICT_CODE_W-1:0] last_code;
  assign last_code = ~({ICT_CODE_W{1'b1}} << weight);

  a_weight : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_advance && !i_load && (code_r != '0) && (code_r != last_code))
    |=> ($countones(code_r) == $countones($past(code_r))));
`endif

endmodule
