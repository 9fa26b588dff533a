// =============================================================================
// kd_lock_checker.sv : lock invariants at the ports of the quadrant
// =============================================================================

`timescale 1ns / 1ps

module kd_lock_checker #(
  parameter int unsigned NUM_EP     = 8,
  parameter int unsigned NUM_COLLAR = 4
) (
  input  logic                       i_clk,
  input  logic                       i_por_n,
  input  logic                       i_lock,
  input  logic                       i_irq,
  input  logic [NUM_EP-1:0]          i_scan_en,
  input  logic [NUM_EP-1:0]          i_shift_en,
  input  logic [NUM_EP-1:0]          i_cap_en,
  input  logic [NUM_COLLAR-1:0]      i_sram_wr,
  input  logic                       i_d2d_test_en,
  input  logic                       i_bsr_mode,
  input  logic                       i_bsr_highz,
  input  logic                       i_bsr_update,
  input  logic                       i_bsr_capture,
  input  logic                       i_bsr_shift,
  input  logic                       i_fuse_read,
  input  logic [kd_pkg::FUSE_AW-1:0] i_fuse_addr
);

  import kd_pkg::*;

  // ---------------------------------------------------------------------------
  // State seen by the tests
  // ---------------------------------------------------------------------------
  int unsigned     violations  = 0;
  int unsigned     lc_reads    = 0;
  bit              lc_done     = 1'b0;
  bit              enabled     = 1'b0;
  longint unsigned lock_cycles = 0;
  logic            lock_q      = 1'b1;
  logic            fuse_read_q = 1'b0;
  logic [FUSE_AW-1:0] fuse_addr_q = '0;
  string           first_msgs [$];

  function automatic void violation(input string what);
    violations++;
    if (first_msgs.size() < 8) first_msgs.push_back($sformatf("time=%0t %s", $realtime, what));
    if (violations <= 8)
      $display("LOCK VIOLATION time=%0t: %s (lock=%b lc_done=%b mode=%b highz=%b upd=%b cap=%b sh=%b)",
               $realtime, what, i_lock, lc_done, i_bsr_mode, i_bsr_highz, i_bsr_update,
               i_bsr_capture, i_bsr_shift);
  endfunction

  // Lifecycle copies are words below REPAIR_BASE; four completed reads end the
  // window in which the part must still be locked
  always @(posedge i_clk or negedge i_por_n) begin
    if (!i_por_n) begin
      lc_reads    <= 0;
      lc_done     <= 1'b0;
      fuse_read_q <= 1'b0;
      fuse_addr_q <= '0;
    end else begin
      fuse_read_q <= i_fuse_read;
      fuse_addr_q <= i_fuse_addr;
      if (fuse_read_q && !i_fuse_read && (fuse_addr_q < FUSE_AW'(LIFECYCLE_COPIES))) begin
        lc_reads <= lc_reads + 1;
        if (lc_reads + 1 >= LIFECYCLE_COPIES) lc_done <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants, sampled mid-cycle so combinational gating has settled
  // ---------------------------------------------------------------------------
  always @(negedge i_clk) begin
    if (enabled && i_por_n) begin
      if (i_lock !== 1'b0 && i_lock !== 1'b1) violation("o_lock is X");
      if (!lc_done && i_lock !== 1'b1) violation("o_lock low before the lifecycle read ended");
      if (i_lock === 1'b1) begin
        lock_cycles++;
        if (|i_scan_en)     violation($sformatf("o_scan_en 0x%0h while locked", i_scan_en));
        if (|i_shift_en)    violation($sformatf("o_shift_en 0x%0h while locked", i_shift_en));
        if (|i_cap_en)      violation($sformatf("o_cap_en 0x%0h while locked", i_cap_en));
        if (|i_sram_wr)     violation($sformatf("collar SRAM write 0x%0h while locked", i_sram_wr));
        if (i_d2d_test_en)  violation("o_d2d_test_en while locked");
        if (i_bsr_mode)     violation("o_bsr_mode while locked");
        if (i_bsr_highz)    violation("o_bsr_highz while locked");
        if (i_bsr_update)   violation("o_bsr_update while locked");
        if (i_bsr_capture)  violation("o_bsr_capture while locked");
        if (i_bsr_shift)    violation("o_bsr_shift while locked");
        // o_irq is a flop of the registered lock: one cycle of lag is specified
        if (lock_q === 1'b1 && i_irq) violation("o_irq while locked");
      end
      lock_q <= i_lock;
    end
  end

endmodule
