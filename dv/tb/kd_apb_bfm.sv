// =============================================================================
// kd_apb_bfm.sv : APB4 master with a ready timeout
// =============================================================================

module kd_apb_bfm (
  input  logic                          i_clk,
  output logic                          o_psel,
  output logic                          o_penable,
  output logic                          o_pwrite,
  output logic [kd_pkg::REG_ADDR_W-1:0] o_paddr,
  output logic [kd_pkg::DATA_W-1:0]     o_pwdata,
  output logic [kd_pkg::STRB_W-1:0]     o_pstrb,
  output logic [2:0]                    o_pprot,
  input  logic                          i_pready,
  input  logic [kd_pkg::DATA_W-1:0]     i_prdata,
  input  logic                          i_pslverr
);

  import kd_pkg::*;

  int unsigned timeout_cycles = 2000;
  int unsigned transfers      = 0;
  bit          timed_out      = 1'b0;

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
  end

  // ---------------------------------------------------------------------------
  // Transfer server
  // ---------------------------------------------------------------------------
  // Transfers run in the one process below, so callers hold only a request and
  // a wait, which keeps the simulator's inlined code small. Inputs change at
  // the falling edge. PREADY is read at the falling edge, which shows what the
  // slave presents at the next rising edge because its outputs move only at
  // rising edges.
  bit                req_pending = 1'b0;
  logic              req_write;
  logic [REG_ADDR_W-1:0] req_addr;
  logic [DATA_W-1:0] req_wdata;
  logic [STRB_W-1:0] req_strb;
  logic [2:0]        req_prot;
  logic [DATA_W-1:0] rsp_rdata;
  logic              rsp_slverr;
  int unsigned       rsp_waits;

  initial begin
    int unsigned waited;
    forever begin
      wait (req_pending);
      waited = 0;
      @(negedge i_clk);
      o_psel    = 1'b1;
      o_penable = 1'b0;
      o_pwrite  = req_write;
      o_paddr   = req_addr;
      o_pwdata  = req_write ? req_wdata : $urandom();
      o_pstrb   = req_write ? req_strb : '0;
      o_pprot   = req_prot;
      @(negedge i_clk);
      o_penable = 1'b1;
      while (i_pready !== 1'b1) begin
        if (waited >= timeout_cycles) begin
          timed_out = 1'b1;
          $display("FAIL apb_timeout: no PREADY within %0d cycles at address 0x%04h",
                   timeout_cycles, req_addr);
          $fatal(1, "APB BFM timeout");
        end
        @(negedge i_clk);
        waited++;
      end
      rsp_rdata  = i_prdata;
      rsp_slverr = i_pslverr;
      rsp_waits  = waited;
      @(posedge i_clk);
      @(negedge i_clk);
      o_psel    = 1'b0;
      o_penable = 1'b0;
      transfers++;
      req_pending = 1'b0;
    end
  end

  task automatic transfer(input logic write, input logic [REG_ADDR_W-1:0] addr,
                          input logic [DATA_W-1:0] wdata, input logic [STRB_W-1:0] strb,
                          input logic [2:0] prot, output logic [DATA_W-1:0] rdata,
                          output logic slverr, output int unsigned wait_cycles);
    req_write   = write;
    req_addr    = addr;
    req_wdata   = wdata;
    req_strb    = strb;
    req_prot    = prot;
    req_pending = 1'b1;
    wait (!req_pending);
    rdata       = rsp_rdata;
    slverr      = rsp_slverr;
    wait_cycles = rsp_waits;
  endtask

  task automatic write(input logic [REG_ADDR_W-1:0] addr, input logic [DATA_W-1:0] wdata,
                       output logic slverr, input logic [STRB_W-1:0] strb = '1,
                       input logic [2:0] prot = 3'b000);
    logic [DATA_W-1:0] unused_rdata;
    int unsigned       waited;
    transfer(1'b1, addr, wdata, strb, prot, unused_rdata, slverr, waited);
  endtask

  task automatic read(input logic [REG_ADDR_W-1:0] addr, output logic [DATA_W-1:0] rdata,
                      output logic slverr, input logic [2:0] prot = 3'b000);
    int unsigned waited;
    transfer(1'b0, addr, '0, '0, prot, rdata, slverr, waited);
  endtask

endmodule
