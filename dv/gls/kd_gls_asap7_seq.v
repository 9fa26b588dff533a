// =============================================================================
// kd_gls_asap7_seq.v : zero-delay flop models of the ASAP7 cells for Verilator
// =============================================================================

// In a Verilator build, a flop made of the PDK's sequential UDPs takes a
// value written at the same clock edge, so a two-flop shift register loses a
// stage. These models update in the NBA region instead. Icarus keeps the PDK
// models.

`timescale 1ns / 1ps

// =============================================================================
// Rising edge
// =============================================================================
module DFFHQNx1_ASAP7_75t_R (output reg QN, input D, input CLK);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (output reg QN, input D, input CLK);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (output reg QN, input D, input CLK);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (output reg Q, input D, input CLK);
  always @(posedge CLK) Q <= D;
endmodule

// =============================================================================
// Falling edge
// =============================================================================
module DFFLQNx1_ASAP7_75t_R (output reg QN, input D, input CLK);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx2_ASAP7_75t_R (output reg QN, input D, input CLK);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx3_ASAP7_75t_R (output reg QN, input D, input CLK);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQx4_ASAP7_75t_R (output reg Q, input D, input CLK);
  always @(negedge CLK) Q <= D;
endmodule

// =============================================================================
// Asynchronous set and reset
// =============================================================================
// Set wins over reset, as in the PDK table. A set released while reset is
// still low holds until the next clock or reset edge.
module DFFASRHQNx1_ASAP7_75t_R (output reg QN, input D, input RESETN, input SETN, input CLK);
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN)        QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else              QN <= ~D;
  end
endmodule
