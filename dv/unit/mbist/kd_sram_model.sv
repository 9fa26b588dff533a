// =============================================================================
// kd_sram_model.sv : faulty SRAM with spare rows, columns and latency
// =============================================================================

module kd_sram_model #(
  parameter int unsigned DEPTH  = 1024,
  parameter int unsigned WIDTH  = 32,
  parameter int unsigned RD_LAT = 1,
  parameter int          SEED   = 1,
  localparam int unsigned AW    = $clog2(DEPTH)
) (
  input  logic                                                     i_clk,
  input  logic                                                     i_en,
  input  logic                                                     i_we,
  input  logic [AW-1:0]                                            i_addr,
  input  logic [WIDTH-1:0]                                         i_wdata,
  output logic [WIDTH-1:0]                                         o_rdata,
  input  logic [kd_pkg::MAX_SPARE_ROWS-1:0]                        i_srow_en,
  input  logic [kd_pkg::MAX_SPARE_ROWS-1:0][AW-1:0]                i_srow_addr,
  input  logic [kd_pkg::MAX_SPARE_COLS-1:0]                        i_scol_en,
  input  logic [kd_pkg::MAX_SPARE_COLS-1:0][kd_pkg::MEM_BIT_W-1:0] i_scol_bit
);

  import kd_mbist_tb_pkg::*;

  kd_mbist_tb_pkg::fault_mem mem;
  logic [RD_LAT-1:0][WIDTH-1:0] pipe_r;
  int unsigned writes;
  int unsigned reads;

  initial begin
    mem    = new(DEPTH, WIDTH, SEED);
    writes = 0;
    reads  = 0;
  end

  function automatic repair_t cur_repair();
    repair_t r;
    r = no_repair();
    for (int i = 0; i < kd_pkg::MAX_SPARE_ROWS; i++) begin
      r.srow_en[i]   = i_srow_en[i];
      r.srow_addr[i] = int'(i_srow_addr[i]);
    end
    for (int j = 0; j < kd_pkg::MAX_SPARE_COLS; j++) begin
      r.scol_en[j]  = i_scol_en[j];
      r.scol_bit[j] = int'(i_scol_bit[j]);
    end
    return r;
  endfunction

  // Read data is valid RD_LAT cycles after the request; garbage otherwise
  always @(posedge i_clk) begin
    logic [WIDTH-1:0] d;
    d = WIDTH'({$urandom, $urandom, $urandom, $urandom, $urandom});
    if (i_en && i_we) begin
      mem.write(int'(i_addr), MAXW'(i_wdata), cur_repair());
      writes++;
    end else if (i_en) begin
      d = WIDTH'(mem.read(int'(i_addr), cur_repair()));
      reads++;
    end
    pipe_r[0] <= d;
    for (int k = 1; k < RD_LAT; k++) pipe_r[k] <= pipe_r[k-1];
  end

  assign o_rdata = pipe_r[RD_LAT-1];

endmodule
