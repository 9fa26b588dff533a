// =============================================================================
// kd_chain_model.sv : internal scan chain with a fixed capture function
// =============================================================================

module kd_chain_model #(
  parameter int unsigned MAX_LEN = 512,
  parameter int unsigned PORT    = 0
) (
  input  logic i_clk,
  input  logic i_si,
  input  logic i_se,
  input  logic i_ce,
  output logic o_so
);

  import kd_ref_pkg::*;

  // Flops load only with the clock enable: a shift with scan enable, else a
  // capture. Position 0 drives scan out; scan in enters at position len-1.
  int unsigned     len = 40;
  logic            cells [MAX_LEN] = '{default: 1'b0};
  longint unsigned shifts   = 0;
  longint unsigned captures = 0;
  realtime         first_load = -1.0;

  task automatic set_length(input int unsigned n);
    if (n < 1 || n > MAX_LEN) $fatal(1, "chain model %0d: length %0d out of range", PORT, n);
    len = n;
  endtask

  task automatic load(input logic [MAX_LEN-1:0] value);
    for (int i = 0; i < MAX_LEN; i++) cells[i] = value[i];
  endtask

  function automatic logic [MAX_LEN-1:0] contents();
    logic [MAX_LEN-1:0] v = '0;
    for (int i = 0; i < int'(len); i++) v[i] = cells[i];
    return v;
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_ce && i_se) begin
      for (int i = 0; i < MAX_LEN - 1; i++) begin
        if (i < int'(len) - 1) cells[i] <= cells[i+1];
      end
      cells[len-1] <= i_si;
      shifts <= shifts + 1;
      if (first_load < 0.0) first_load = $realtime;
    end else if (i_ce) begin
      for (int i = 0; i < MAX_LEN; i++) begin
        if (i < int'(len)) cells[i] <= chain_capture_bit(PORT, i, cells[i]);
      end
      captures <= captures + 1;
      if (first_load < 0.0) first_load = $realtime;
    end
  end

  assign o_so = cells[0];

endmodule
