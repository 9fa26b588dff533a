// =============================================================================
// kd_sched_reg_bfm.sv : register-bus master for the scheduler bench
// =============================================================================

module kd_sched_reg_bfm
  import kd_pkg::*;
(
  input  logic     i_clk,
  input  logic     i_rst_n,
  output logic     o_reg_valid,
  output reg_req_t o_reg_req,
  input  logic     i_reg_rsp_valid,
  input  reg_rsp_t i_reg_rsp
);

  localparam int RSP_TIMEOUT = 64;

  int outstanding;
  int answers;
  int errors;

  initial begin
    o_reg_valid = 1'b0;
    o_reg_req   = '0;
    outstanding = 0;
    answers     = 0;
    errors      = 0;
  end

  // Exactly one answer a request, none in reset
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding <= 0;
    end else if (i_reg_rsp_valid) begin
      if (outstanding != 1) begin
        errors++;
        $display("ERROR: reg bfm: answer without a request");
      end
      outstanding <= 0;
      answers     <= answers + 1;
    end
  end

  // One request, in the next cycle or, with now set, in this one. A reset
  // while it waits ends the wait with error and aborted set, because the
  // request is then lost.
  task automatic access(input bit write, input logic [REG_OFFSET_W-1:0] offset,
                        input logic [DATA_W-1:0] wdata, output logic [DATA_W-1:0] rdata,
                        output bit error, output bit aborted,
                        input reg_master_e master = MASTER_APB, input bit now = 1'b0);
    int waited;
    aborted = 1'b0;
    if (!now) begin
      @(posedge i_clk);
      #1;
    end
    while (!i_rst_n) begin
      @(posedge i_clk);
      #1;
    end
    o_reg_valid      = 1'b1;
    o_reg_req.master = master;
    o_reg_req.write  = write;
    o_reg_req.addr   = {BLOCK_SCHED, offset};
    o_reg_req.wdata  = wdata;
    o_reg_req.wstrb  = '1;
    outstanding      = 1;
    @(posedge i_clk);
    #1;
    o_reg_valid = 1'b0;
    o_reg_req   = '0;
    waited      = 1;
    while (!i_reg_rsp_valid) begin
      if (!i_rst_n) begin
        aborted = 1'b1;
        break;
      end
      @(posedge i_clk);
      #1;
      waited++;
      if (waited > RSP_TIMEOUT) begin
        errors++;
        $display("ERROR: reg bfm: no answer to offset 0x%02h", offset);
        break;
      end
    end
    rdata = i_reg_rsp.rdata;
    error = i_reg_rsp.error | aborted;
  endtask

endmodule
