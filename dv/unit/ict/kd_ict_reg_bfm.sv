// =============================================================================
// kd_ict_reg_bfm.sv : register-bus master for the engine bench
// =============================================================================

module kd_ict_reg_bfm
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
  int last_latency;

  initial begin
    o_reg_valid = 1'b0;
    o_reg_req   = '0;
    outstanding = 0;
    answers     = 0;
  end

  // Every request gets exactly one answer
  always @(posedge i_clk) begin
    if (i_reg_rsp_valid) begin
      if (outstanding != 1) begin
        $fatal(1, "reg bfm: answer without a request (outstanding %0d)", outstanding);
      end
      outstanding <= 0;
      answers     <= answers + 1;
    end
  end

  task automatic access(input reg_master_e master, input bit write,
                        input logic [REG_OFFSET_W-1:0] offset,
                        input logic [DATA_W-1:0] wdata,
                        output logic [DATA_W-1:0] rdata, output bit error);
    int waited;
    @(posedge i_clk);
    #1;
    o_reg_valid      = 1'b1;
    o_reg_req.master = master;
    o_reg_req.write  = write;
    o_reg_req.addr   = {BLOCK_ICT, offset};
    o_reg_req.wdata  = wdata;
    o_reg_req.wstrb  = '1;
    outstanding      = 1;
    @(posedge i_clk);
    #1;
    o_reg_valid = 1'b0;
    o_reg_req   = '0;
    waited      = 1;
    while (!i_reg_rsp_valid) begin
      @(posedge i_clk);
      #1;
      waited++;
      if (waited > RSP_TIMEOUT) begin
        $fatal(1, "reg bfm: no answer to offset 0x%02h", offset);
      end
    end
    last_latency = waited;
    rdata = i_reg_rsp.rdata;
    error = i_reg_rsp.error;
    @(posedge i_clk);
    #1;
  endtask

  task automatic write(input logic [REG_OFFSET_W-1:0] offset, input logic [DATA_W-1:0] wdata,
                       input bit expect_error = 1'b0, input reg_master_e master = MASTER_APB);
    logic [DATA_W-1:0] rdata;
    bit                error;
    access(master, 1'b1, offset, wdata, rdata, error);
    if (error != expect_error) begin
      $fatal(1, "reg bfm: write 0x%02h = 0x%08h answered error %0b, expected %0b",
             offset, wdata, error, expect_error);
    end
  endtask

  task automatic read(input logic [REG_OFFSET_W-1:0] offset, output logic [DATA_W-1:0] rdata,
                      input bit expect_error = 1'b0, input reg_master_e master = MASTER_APB);
    bit error;
    access(master, 1'b0, offset, '0, rdata, error);
    if (error != expect_error) begin
      $fatal(1, "reg bfm: read 0x%02h answered error %0b, expected %0b",
             offset, error, expect_error);
    end
  endtask

endmodule
