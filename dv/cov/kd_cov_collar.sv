// =============================================================================
// kd_cov_collar.sv : collar geometry and read latency cover points
// =============================================================================

// Parameters are constants, so each cover point below can only be hit by a
// collar built with that geometry
module kd_cov_collar
  import kd_pkg::*;
#(
  parameter int unsigned DEPTH      = 1024,
  parameter int unsigned WIDTH      = 32,
  parameter int unsigned RD_LAT     = 1,
  parameter int unsigned SPARE_ROWS = 4,
  parameter int unsigned SPARE_COLS = 2
) (
  input  logic  i_clk,
  input  logic  i_rst_n,
  input  logic  i_read
);

  // Read latency
  c_rd_lat_1: cover property (@(posedge i_clk) disable iff (!i_rst_n) i_read && (RD_LAT == 1));
  c_rd_lat_2: cover property (@(posedge i_clk) disable iff (!i_rst_n) i_read && (RD_LAT == 2));
  c_rd_lat_3: cover property (@(posedge i_clk) disable iff (!i_rst_n) i_read && (RD_LAT == 3));

  // Depth class
  c_depth_min: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read && (DEPTH == MEM_DEPTH_MIN));
  c_depth_mid: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read && (DEPTH > MEM_DEPTH_MIN) && (DEPTH < MEM_DEPTH_MAX));
  c_depth_max: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read && (DEPTH == MEM_DEPTH_MAX));
  c_depth_not_pow2: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read && ((DEPTH & (DEPTH - 1)) != 0));

  // Width class
  c_width_min: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read && (WIDTH == MEM_WIDTH_MIN));
  c_width_mid: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read && (WIDTH > MEM_WIDTH_MIN) && (WIDTH < MEM_WIDTH_MAX));
  c_width_max: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read && (WIDTH == MEM_WIDTH_MAX));

  // Spare class
  c_spares_none: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read && (SPARE_ROWS == 0) && (SPARE_COLS == 0));
  c_spares_rows_only: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read && (SPARE_ROWS > 0) && (SPARE_COLS == 0));
  c_spares_full: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read && (SPARE_ROWS == MAX_SPARE_ROWS) && (SPARE_COLS == MAX_SPARE_COLS));

endmodule

bind kd_mem_collar kd_cov_collar #(
  .DEPTH      (DEPTH),
  .WIDTH      (WIDTH),
  .RD_LAT     (RD_LAT),
  .SPARE_ROWS (SPARE_ROWS),
  .SPARE_COLS (SPARE_COLS)
) u_cov_collar (
  .i_clk   (i_clk),
  .i_rst_n (rst_n),
  .i_read  (o_sram_en && !o_sram_we)
);
