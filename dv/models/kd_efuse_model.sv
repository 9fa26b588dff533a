// =============================================================================
// kd_efuse_model.sv : eFuse macro model with access and pulse checks
// =============================================================================

`timescale 1ns / 1ps

module kd_efuse_model #(
  parameter int unsigned WORDS         = kd_pkg::FUSE_WORDS,
  parameter int unsigned ACCESS_CYCLES = 3,
  parameter int unsigned PULSE_MIN     = 32,
  parameter int unsigned PULSE_MAX     = 256,
  parameter int unsigned RECOVER_MIN   = 4
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  logic [kd_pkg::FUSE_AW-1:0]        i_addr,
  input  logic [kd_pkg::FUSE_BIT_W-1:0]     i_bit,
  input  logic                              i_read,
  input  logic                              i_prog,
  output logic [kd_pkg::DATA_W-1:0]         o_rdata
);

  logic [kd_pkg::DATA_W-1:0] array [WORDS];
  logic [kd_pkg::DATA_W-1:0] weak_mask [WORDS];
  int unsigned               read_cycles;
  int unsigned               pulse_cycles;
  int unsigned               idle_cycles;
  int unsigned               violations;
  int unsigned               bits_programmed;
  int unsigned               weak_pulses;
  int unsigned               repeat_pulses;
  int unsigned               cut_pulses;
  int unsigned               recover_min;
  int unsigned               release_min;
  int unsigned               release_idle;
  bit                        cut_allowed;
  bit                        after_prog;
  bit                        after_read;
  bit                        after_reset;
  logic                      prog_q;
  logic                      read_q;
  logic [kd_pkg::FUSE_AW-1:0]    addr_q;
  logic [kd_pkg::FUSE_BIT_W-1:0] bit_q;

  initial begin
    for (int i = 0; i < WORDS; i++) begin
      array[i] = '0;
      weak_mask[i] = '0;
    end
    read_cycles     = 0;
    pulse_cycles    = 0;
    idle_cycles     = RECOVER_MIN;
    violations      = 0;
    bits_programmed = 0;
    weak_pulses     = 0;
    repeat_pulses   = 0;
    cut_pulses      = 0;
    recover_min     = RECOVER_MIN;
    release_min     = RECOVER_MIN;
    release_idle    = 0;
    cut_allowed     = 1'b0;
    after_prog      = 1'b0;
    after_read      = 1'b0;
    after_reset     = 1'b0;
    prog_q          = 1'b0;
    read_q          = 1'b0;
    addr_q          = '0;
    bit_q           = '0;
  end

  // Before the access time the sense amplifiers give garbage
  assign o_rdata = (i_read && (read_cycles >= ACCESS_CYCLES)) ? array[i_addr] : 32'hDEAD_BEEF;

  function automatic void violation(input string what);
    violations++;
    $display("EFUSE VIOLATION at %0t: %s", $time, what);
  endfunction

  always @(posedge i_clk) begin
    if (i_read && i_prog) begin
      violation("read and program together");
    end
    if (!i_rst_n && (i_read || i_prog)) begin
      violation("strobe high during reset");
    end
    if ((i_read && !read_q) || (i_prog && !prog_q)) begin
      if (after_prog && (idle_cycles < recover_min)) begin
        violation($sformatf("recovery %0d cycles", idle_cycles));
      end
      if (after_read && (idle_cycles == 0)) begin
        violation("no idle cycle after a read");
      end
      if (after_reset && (release_idle < release_min)) begin
        violation($sformatf("recovery %0d cycles after reset release", release_idle));
      end
      after_prog  = 1'b0;
      after_read  = 1'b0;
      after_reset = 1'b0;
    end
    if (i_read && read_q && (i_addr != addr_q)) begin
      violation("address changed during read");
    end
    if (i_prog && prog_q && ((i_addr != addr_q) || (i_bit != bit_q))) begin
      violation("address changed during program pulse");
    end

    read_cycles  <= i_read ? read_cycles + 1 : 0;
    pulse_cycles <= i_prog ? pulse_cycles + 1 : 0;
    idle_cycles  <= (i_read || i_prog) ? 0 : idle_cycles + 1;
    release_idle <= (!i_rst_n || i_read || i_prog) ? 0 : release_idle + 1;

    if (!i_read && read_q) begin
      after_read = 1'b1;
    end

    // A pulse cut short by a reset blows nothing, and is a violation unless
    // the bench expects cuts
    if (!i_prog && prog_q) begin
      after_prog = 1'b1;
      if (cut_allowed && (pulse_cycles < PULSE_MIN)) begin
        cut_pulses++;
      end else if (pulse_cycles < PULSE_MIN || pulse_cycles > PULSE_MAX) begin
        violation($sformatf("pulse width %0d cycles", pulse_cycles));
      end else if (weak_mask[addr_q][bit_q]) begin
        weak_pulses++;
      end else begin
        if (array[addr_q][bit_q]) repeat_pulses++;
        array[addr_q][bit_q] <= 1'b1;
        bits_programmed++;
      end
    end

    // Reset recovery replaces that of a cut pulse or read and is counted
    // from the release
    if (!i_rst_n) begin
      after_reset = 1'b1;
      after_prog  = 1'b0;
      after_read  = 1'b0;
    end

    prog_q <= i_prog;
    read_q <= i_read;
    addr_q <= i_addr;
    bit_q  <= i_bit;
  end

  function automatic void preload(input int unsigned addr, input logic [31:0] value);
    array[addr] = value;
  endfunction

  // A weak fuse takes a correct pulse and stays blank
  function automatic void set_weak(input int unsigned addr, input logic [31:0] mask);
    weak_mask[addr] = mask;
  endfunction

  function automatic logic [31:0] peek(input int unsigned addr);
    return array[addr];
  endfunction

  function automatic void set_weak_bit(input int unsigned addr, input int unsigned bitpos);
    weak_mask[addr][bitpos] = 1'b1;
  endfunction

  // Run-time recovery minimum, for benches whose controller timing differs
  // from the instance parameter
  function automatic void set_recover_min(input int unsigned cycles);
    recover_min = cycles;
  endfunction

  // Idle cycles needed between a reset release and the next access. A bench
  // that does not check this ties i_rst_n high.
  function automatic void set_release_min(input int unsigned cycles);
    release_min = cycles;
  endfunction

  function automatic void allow_cut(input bit allowed);
    cut_allowed = allowed;
  endfunction

  function automatic void clear_weak();
    for (int i = 0; i < WORDS; i++) begin
      weak_mask[i] = '0;
    end
  endfunction

endmodule
