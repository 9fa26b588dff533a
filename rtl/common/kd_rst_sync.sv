// =============================================================================
// kd_rst_sync.sv : reset synchronizer, asynchronous assert, synchronous release
// =============================================================================

module kd_rst_sync (
  input  logic i_clk,
  input  logic i_rst_n,
  output logic o_rst_n
);

  kd_sync #(
    .WIDTH       (1),
    .STAGES      (2),
    .RESET_VALUE (1'b0),
    .ASYNC_RESET (1'b1)
  ) u_sync (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_d     (1'b1),
    .o_q     (o_rst_n)
  );

endmodule
