// =============================================================================
// kd_ict_d2d_model.sv : die-to-die package model with shorts and opens
// =============================================================================

module kd_ict_d2d_model
  import kd_pkg::*;
  import kd_ict_ref_pkg::*;
(
  input  logic                 i_clk,
  input  logic [D2D_LANES-1:0] i_tx,
  output logic [D2D_LANES-1:0] o_rx
);

  // Physical view: a short is the wired function of its lanes' drives, an
  // open reads the open value, and every other lane reads its own drive.
  ict_faults faults;
  bit        wired_and;
  bit        open_value;

  initial begin
    faults     = new();
    wired_and  = 1'b0;
    open_value = 1'b0;
    o_rx       = '0;
  end

  task automatic configure(ict_faults f, bit wired_and_in, bit open_value_in);
    faults     = f;
    wired_and  = wired_and_in;
    open_value = open_value_in;
  endtask

  // Settles half a cycle after the drive edge, away from the capture edge
  always @(posedge i_clk) begin
    lanes_t drive_analysis;
    lanes_t rx_analysis;
    #0.5;
    drive_analysis = wired_and ? ~lanes_t'(i_tx) : lanes_t'(i_tx);
    rx_analysis    = faults.apply(drive_analysis, open_value ^ wired_and);
    o_rx = wired_and ? ~rx_analysis : rx_analysis;
  end

endmodule
