// =============================================================================
// kd_flop_window.sv : flop models with a random sampling window
// =============================================================================

// The Yosys gate flops of a netlist are renamed to the kd_win_dff_* modules
// below. Each flop samples its D input as it was a random time before its
// clock edge, from 1 ps to window_ps, drawn again for every flop and every
// edge. A D input that changes inside the window is therefore taken old by
// some flops and new by others, as metastable first stages, skewed data
// paths or a reset asserted at the edge would resolve. D changes caused by
// the same edge come after the sample, as in a flop that meets hold.

`timescale 1ps / 1ps

package kd_flop_window_pkg;
  int unsigned window_ps = 1;
  int unsigned seed      = 1;
endpackage

// =============================================================================
// Window flop
// =============================================================================
module kd_win_flop #(
  parameter bit FALLING   = 1'b0,
  parameter bit HAS_RESET = 1'b0,
  parameter bit RESET_LOW = 1'b1,
  parameter bit RESET_VAL = 1'b0
) (
  input  logic i_clk,
  input  logic i_d,
  input  logic i_rst,
  output logic o_q
);

  logic        clk_edge;
  logic        rst_on;
  logic        seen      = 1'b0;
  logic        d_now     = 1'b0;
  logic        d_before1 = 1'b0;
  logic        d_before2 = 1'b0;
  longint      t_change1 = -1;
  longint      t_change2 = -1;
  int unsigned rng_state = 0;

  assign clk_edge = FALLING ? !i_clk : i_clk;
  assign rst_on   = HAS_RESET && (RESET_LOW ? !i_rst : i_rst);

  // Last two changes of D, one entry per time step. A one-bit input that
  // changes for the first time held the other value before.
  always @(i_d) begin
    if ($time != t_change1) begin
      t_change2 = t_change1;
      d_before2 = d_before1;
      t_change1 = $time;
      d_before1 = seen ? d_now : !i_d;
    end
    d_now = i_d;
    seen  = 1'b1;
  end

  function automatic int unsigned next_random();
    string       name;
    int unsigned h;
    if (rng_state == 0) begin
      name = $sformatf("%m");
      h    = 32'h811C_9DC5 ^ kd_flop_window_pkg::seed;
      for (int i = 0; i < name.len(); i++) h = (h ^ 32'(name[i])) * 32'h0100_0193;
      rng_state = (h == 0) ? 32'h1 : h;
    end
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic logic d_at(input longint t);
    if (!seen) return i_d;
    if (t >= t_change1) return d_now;
    if (t >= t_change2) return d_before1;
    return d_before2;
  endfunction

  always @(posedge clk_edge or posedge rst_on) begin
    if (rst_on) begin
      o_q <= RESET_VAL;
    end else begin
      o_q <= d_at($time - 1 - longint'(next_random() % kd_flop_window_pkg::window_ps));
    end
  end

endmodule

// =============================================================================
// Yosys gate flop types
// =============================================================================
module kd_win_dff_p (input logic C, input logic D, output logic Q);
  kd_win_flop #(.FALLING(1'b0)) u_flop (.i_clk(C), .i_d(D), .i_rst(1'b0), .o_q(Q));
endmodule

module kd_win_dff_n (input logic C, input logic D, output logic Q);
  kd_win_flop #(.FALLING(1'b1)) u_flop (.i_clk(C), .i_d(D), .i_rst(1'b0), .o_q(Q));
endmodule

module kd_win_dff_pn0 (input logic C, input logic D, input logic R, output logic Q);
  kd_win_flop #(.FALLING(1'b0), .HAS_RESET(1'b1), .RESET_LOW(1'b1), .RESET_VAL(1'b0))
    u_flop (.i_clk(C), .i_d(D), .i_rst(R), .o_q(Q));
endmodule

module kd_win_dff_pn1 (input logic C, input logic D, input logic R, output logic Q);
  kd_win_flop #(.FALLING(1'b0), .HAS_RESET(1'b1), .RESET_LOW(1'b1), .RESET_VAL(1'b1))
    u_flop (.i_clk(C), .i_d(D), .i_rst(R), .o_q(Q));
endmodule

module kd_win_dff_pp0 (input logic C, input logic D, input logic R, output logic Q);
  kd_win_flop #(.FALLING(1'b0), .HAS_RESET(1'b1), .RESET_LOW(1'b0), .RESET_VAL(1'b0))
    u_flop (.i_clk(C), .i_d(D), .i_rst(R), .o_q(Q));
endmodule

module kd_win_dff_pp1 (input logic C, input logic D, input logic R, output logic Q);
  kd_win_flop #(.FALLING(1'b0), .HAS_RESET(1'b1), .RESET_LOW(1'b0), .RESET_VAL(1'b1))
    u_flop (.i_clk(C), .i_d(D), .i_rst(R), .o_q(Q));
endmodule

module kd_win_dff_nn0 (input logic C, input logic D, input logic R, output logic Q);
  kd_win_flop #(.FALLING(1'b1), .HAS_RESET(1'b1), .RESET_LOW(1'b1), .RESET_VAL(1'b0))
    u_flop (.i_clk(C), .i_d(D), .i_rst(R), .o_q(Q));
endmodule

module kd_win_dff_nn1 (input logic C, input logic D, input logic R, output logic Q);
  kd_win_flop #(.FALLING(1'b1), .HAS_RESET(1'b1), .RESET_LOW(1'b1), .RESET_VAL(1'b1))
    u_flop (.i_clk(C), .i_d(D), .i_rst(R), .o_q(Q));
endmodule

module kd_win_dff_np0 (input logic C, input logic D, input logic R, output logic Q);
  kd_win_flop #(.FALLING(1'b1), .HAS_RESET(1'b1), .RESET_LOW(1'b0), .RESET_VAL(1'b0))
    u_flop (.i_clk(C), .i_d(D), .i_rst(R), .o_q(Q));
endmodule

module kd_win_dff_np1 (input logic C, input logic D, input logic R, output logic Q);
  kd_win_flop #(.FALLING(1'b1), .HAS_RESET(1'b1), .RESET_LOW(1'b0), .RESET_VAL(1'b1))
    u_flop (.i_clk(C), .i_d(D), .i_rst(R), .o_q(Q));
endmodule
