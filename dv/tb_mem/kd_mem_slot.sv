// =============================================================================
// kd_mem_slot.sv : one collar, its SRAM, traffic and lock monitor
// =============================================================================

module kd_mem_slot #(
  parameter int unsigned DEPTH      = 64,
  parameter int unsigned WIDTH      = 8,
  parameter int unsigned RD_LAT     = 1,
  parameter int unsigned SPARE_ROWS = 0,
  parameter int unsigned SPARE_COLS = 0
) (
  input  logic          i_clk,
  input  logic [6:0]    i_id,
  input  logic          i_rst_n,
  input  logic          i_func_rst_n,
  input  logic          i_lock,
  input  logic          i_traffic,
  input  kd_pkg::mop_t  i_mop,
  output logic          o_fail,
  output logic          o_rb_valid,
  output logic [7:0]    o_rb_data
);

  // One class per geometry keeps the generated model small
  /* verilator no_inline_module */

  import kd_pkg::*;
  import kd_mem_ref_pkg::*;

  localparam int unsigned AW = $clog2(DEPTH);

  logic                                  func_en;
  logic                                  func_we;
  logic [AW-1:0]                         func_addr;
  logic [WIDTH-1:0]                      func_wdata;
  logic [WIDTH-1:0]                      func_rdata;
  logic                                  sram_en;
  logic                                  sram_we;
  logic [AW-1:0]                         sram_addr;
  logic [WIDTH-1:0]                      sram_wdata;
  logic [WIDTH-1:0]                      sram_rdata;
  logic [MAX_SPARE_ROWS-1:0]             srow_en;
  logic [MAX_SPARE_ROWS-1:0][AW-1:0]     srow_addr;
  logic [MAX_SPARE_COLS-1:0]             scol_en;
  logic [MAX_SPARE_COLS-1:0][7:0]        scol_bit;
  logic                                  collar_fail;

  kd_mem_collar #(
    .DEPTH      (DEPTH),
    .WIDTH      (WIDTH),
    .RD_LAT     (RD_LAT),
    .SPARE_ROWS (SPARE_ROWS),
    .SPARE_COLS (SPARE_COLS)
  ) u_collar (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_lock       (i_lock),
    .i_collar_id  (i_id[COLLAR_ID_W-1:0]),
    .i_mop        (i_mop),
    .o_fail       (collar_fail),
    .o_rb_valid   (o_rb_valid),
    .o_rb_data    (o_rb_data),
    .i_func_en    (func_en),
    .i_func_we    (func_we),
    .i_func_addr  (func_addr),
    .i_func_wdata (func_wdata),
    .o_func_rdata (func_rdata),
    .o_sram_en    (sram_en),
    .o_sram_we    (sram_we),
    .o_sram_addr  (sram_addr),
    .o_sram_wdata (sram_wdata),
    .i_sram_rdata (sram_rdata),
    .o_srow_en    (srow_en),
    .o_srow_addr  (srow_addr),
    .o_scol_en    (scol_en),
    .o_scol_bit   (scol_bit)
  );

  kd_mem_sram #(
    .DEPTH      (DEPTH),
    .WIDTH      (WIDTH),
    .RD_LAT     (RD_LAT),
    .SPARE_ROWS (SPARE_ROWS),
    .SPARE_COLS (SPARE_COLS)
  ) u_sram (
    .i_clk       (i_clk),
    .i_id        (i_id),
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

  // ===========================================================================
  // Late report on the return line
  // ===========================================================================
  // A test sets report_delay to hold back whatever this collar returns from
  // cycle t+8 to t+52 after RUN_END on its op bus, and to send it that many
  // cycles later, so the controller sees a late verdict.
  int unsigned report_delay = 0;
  int unsigned since_end    = 1000;
  longint      slot_cyc     = 0;
  longint      late_at [$];
  logic        late_fail    = 1'b0;
  logic        hold         = 1'b0;

  always @(posedge i_clk) begin
    slot_cyc++;
    if (since_end < 1000) since_end++;
    if (hold && collar_fail) late_at.push_back(slot_cyc - 1 + longint'(report_delay));
    if (i_mop.cmd == MCMD_RUN_END) since_end = 1;
    hold <= report_delay != 0 && since_end >= MOP_FAIL_DELAY &&
            since_end <= kd_mbist_pkg::VERDICT_TIMEOUT;
    if (late_at.size() != 0 && late_at[0] == slot_cyc) begin
      late_fail <= 1'b1;
      void'(late_at.pop_front());
    end else begin
      late_fail <= 1'b0;
    end
  end

  assign o_fail = hold ? 1'b0 : (collar_fail | late_fail);

  // ===========================================================================
  // Functional traffic
  // ===========================================================================
  always @(posedge i_clk) begin
    if (i_traffic && i_func_rst_n) begin
      func_en    <= ($urandom() % 3) == 0;
      func_we    <= $urandom() % 2;
      func_addr  <= AW'($urandom() % DEPTH);
      func_wdata <= WIDTH'({5{$urandom()}});
    end else begin
      func_en    <= 1'b0;
      func_we    <= 1'b0;
      func_addr  <= '0;
      func_wdata <= '0;
    end
  end

  // ===========================================================================
  // Lock monitor and boot select capture
  // ===========================================================================
  // While locked the SRAM port must carry exactly the functional request
  logic func_rst_q = 1'b0;
  always @(posedge i_clk) begin
    if (i_lock) begin
      if (sram_en !== func_en || (func_en && (sram_we !== func_we || sram_addr !== func_addr ||
          (func_we && sram_wdata !== func_wdata)))) begin
        if (u_sram.img.lock_violations < 4)
          $display("LOCK VIOLATION mem %0d at %0t: sram en %b we %b addr %0d, func en %b",
                   i_id, $time, sram_en, sram_we, sram_addr, func_en);
        u_sram.img.lock_violations++;
      end
    end
    if (i_func_rst_n && !func_rst_q) begin
      sel_t s;
      s = '0;
      for (int i = 0; i < int'(MAX_SPARE_ROWS); i++) begin
        s.srow_en[i]   = srow_en[i];
        s.srow_addr[i] = MEM_ADDR_W'(srow_addr[i]);
      end
      s.scol_en  = scol_en;
      s.scol_bit = scol_bit;
      u_sram.img.boot_sel  = s;
      u_sram.img.boot_seen = 1'b1;
    end
    func_rst_q <= i_func_rst_n;
  end

endmodule
