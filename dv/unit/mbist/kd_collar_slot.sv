// =============================================================================
// kd_collar_slot.sv : one collar with its SRAM model and lock monitor
// =============================================================================

module kd_collar_slot #(
  parameter int unsigned DEPTH      = 1024,
  parameter int unsigned WIDTH      = 32,
  parameter int unsigned RD_LAT     = 1,
  parameter int unsigned SPARE_ROWS = 4,
  parameter int unsigned SPARE_COLS = 2,
  parameter int          SEED       = 1,
  localparam int unsigned AW        = $clog2(DEPTH)
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  logic                                i_lock,
  input  logic [kd_pkg::COLLAR_ID_W-1:0]      i_collar_id,
  input  kd_pkg::mop_t                        i_mop,
  output logic                                o_fail,
  output logic                                o_rb_valid,
  output logic [kd_pkg::RB_W-1:0]             o_rb_data,
  input  logic                                i_func_en,
  input  logic                                i_func_we,
  input  logic [kd_pkg::MEM_ADDR_W-1:0]       i_func_addr,
  input  logic [kd_pkg::MEM_WIDTH_MAX-1:0]    i_func_wdata,
  output logic [kd_pkg::MEM_WIDTH_MAX-1:0]    o_func_rdata,
  output int unsigned                         o_lock_violations
);

  logic                                                     sram_en;
  logic                                                     sram_we;
  logic [AW-1:0]                                            sram_addr;
  logic [WIDTH-1:0]                                         sram_wdata;
  logic [WIDTH-1:0]                                         sram_rdata;
  logic [WIDTH-1:0]                                         func_rdata;
  logic [kd_pkg::MAX_SPARE_ROWS-1:0]                        srow_en;
  logic [kd_pkg::MAX_SPARE_ROWS-1:0][AW-1:0]                srow_addr;
  logic [kd_pkg::MAX_SPARE_COLS-1:0]                        scol_en;
  logic [kd_pkg::MAX_SPARE_COLS-1:0][kd_pkg::MEM_BIT_W-1:0] scol_bit;

  // Port map of the collar, shared by the RTL and the netlist
`define KD_SLOT_COLLAR_PORTS \
    .i_clk        (i_clk), \
    .i_rst_n      (i_rst_n), \
    .i_lock       (i_lock), \
    .i_collar_id  (i_collar_id), \
    .i_mop        (i_mop), \
    .o_fail       (o_fail), \
    .o_rb_valid   (o_rb_valid), \
    .o_rb_data    (o_rb_data), \
    .i_func_en    (i_func_en), \
    .i_func_we    (i_func_we), \
    .i_func_addr  (i_func_addr[AW-1:0]), \
    .i_func_wdata (i_func_wdata[WIDTH-1:0]), \
    .o_func_rdata (func_rdata), \
    .o_sram_en    (sram_en), \
    .o_sram_we    (sram_we), \
    .o_sram_addr  (sram_addr), \
    .o_sram_wdata (sram_wdata), \
    .i_sram_rdata (sram_rdata), \
    .o_srow_en    (srow_en), \
    .o_srow_addr  (srow_addr), \
    .o_scol_en    (scol_en), \
    .o_scol_bit   (scol_bit)

  // A gate-level build defines KD_GLS_COLLAR and the geometry of its netlist,
  // whose module the build renames to kd_mem_collar_gate. Collars of that
  // geometry take the netlist and the others stay RTL.
`ifdef KD_GLS_COLLAR
  localparam bit GATE = (DEPTH == `KD_GLS_COLLAR_DEPTH) && (WIDTH == `KD_GLS_COLLAR_WIDTH) &&
                        (RD_LAT == `KD_GLS_COLLAR_RD_LAT) &&
                        (SPARE_ROWS == `KD_GLS_COLLAR_SPARE_ROWS) &&
                        (SPARE_COLS == `KD_GLS_COLLAR_SPARE_COLS);
`else
  localparam bit GATE = 1'b0;
`endif
  logic is_gate;

  assign is_gate = GATE;

  if (GATE) begin : g_gate
`ifdef KD_GLS_COLLAR
    kd_mem_collar_gate u_collar (`KD_SLOT_COLLAR_PORTS);
`endif
  end else begin : g_rtl
    kd_mem_collar #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .RD_LAT     (RD_LAT),
      .SPARE_ROWS (SPARE_ROWS),
      .SPARE_COLS (SPARE_COLS)
    ) u_collar (`KD_SLOT_COLLAR_PORTS);
  end

`undef KD_SLOT_COLLAR_PORTS

  assign o_func_rdata = kd_pkg::MEM_WIDTH_MAX'(func_rdata);

  kd_sram_model #(
    .DEPTH  (DEPTH),
    .WIDTH  (WIDTH),
    .RD_LAT (RD_LAT),
    .SEED   (SEED)
  ) u_sram (
    .i_clk       (i_clk),
    .i_en        (sram_en),
    .i_we        (sram_we),
    .i_addr      (sram_addr),
    .i_wdata     (sram_wdata),
    .o_rdata     (sram_rdata),
    .i_srow_en   (srow_en),
    .i_srow_addr (srow_addr),
    .i_scol_en   (scol_en),
    .i_scol_bit  (scol_bit)
  );

  // Request monitor: a WRITE or READ in cycle t drives the SRAM in cycle t+2
  // with the pattern of the data generation table
  kd_pkg::mop_t mop_q [2];
  logic         lock_q;
  logic         test_m;
  int unsigned  o_req_errors;

  initial begin
    o_req_errors = 0;
    test_m       = 1'b0;
  end

  always @(posedge i_clk) begin
    logic hit;
    logic [kd_pkg::MEM_WIDTH_MAX-1:0] pat;
    kd_pkg::mop_t m;
    m      = mop_q[1];
    hit    = m.bcast || (m.collar == i_collar_id);
    pat    = kd_mbist_tb_pkg::ref_pattern(int'(m.bg), int'(m.addr), WIDTH, m.invert);
    if (i_rst_n && test_m && !i_lock && !lock_q && hit && (int'(m.addr) < DEPTH) &&
        (m.cmd inside {kd_pkg::MCMD_WRITE, kd_pkg::MCMD_READ})) begin
      if (!sram_en || (sram_we != (m.cmd == kd_pkg::MCMD_WRITE)) ||
          (int'(sram_addr) != int'(m.addr)) ||
          (sram_we && (sram_wdata != pat[WIDTH-1:0]))) begin
        o_req_errors <= o_req_errors + 1;
        $error("collar %0d: SRAM request differs from the op at address %0d", i_collar_id, m.addr);
      end
    end
    // Test state as the specification defines it, seen one cycle after the op
    if (!i_rst_n || i_lock) begin
      test_m <= 1'b0;
    end else if (mop_q[0].bcast || (mop_q[0].collar == i_collar_id)) begin
      if (mop_q[0].cmd == kd_pkg::MCMD_RUN_START) test_m <= 1'b1;
      if (mop_q[0].cmd inside {kd_pkg::MCMD_RUN_END, kd_pkg::MCMD_ABORT}) test_m <= 1'b0;
    end
    mop_q[0] <= i_mop;
    mop_q[1] <= mop_q[0];
    lock_q   <= i_lock;
  end

  // Lock monitor: while locked the SRAM port carries only functional requests
  initial o_lock_violations = 0;
  always @(posedge i_clk) begin
    if (i_lock && ((sram_en != i_func_en) || (sram_we != i_func_we) ||
                   (sram_en && (sram_addr != i_func_addr[AW-1:0])) ||
                   (sram_we && (sram_wdata != i_func_wdata[WIDTH-1:0])))) begin
      o_lock_violations <= o_lock_violations + 1;
      $error("collar %0d: test access reached the SRAM while locked", i_collar_id);
    end
  end

endmodule
