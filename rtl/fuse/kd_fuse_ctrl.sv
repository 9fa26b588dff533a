// =============================================================================
// kd_fuse_ctrl.sv : fuse controller registers, boot and programming
// =============================================================================

module kd_fuse_ctrl
  import kd_pkg::*;
  import kd_fuse_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  logic                                i_lock,

  // Register bus
  input  logic                                i_reg_valid,
  input  reg_req_t                            i_reg_req,
  output logic                                o_reg_rsp_valid,
  output reg_rsp_t                            o_reg_rsp,

  // eFuse macro
  output logic [FUSE_AW-1:0]                  o_fuse_addr,
  output logic [FUSE_BIT_W-1:0]               o_fuse_bit,
  output logic                                o_fuse_read,
  output logic                                o_fuse_prog,
  input  logic [DATA_W-1:0]                   i_fuse_rdata,

  // March op-bus injection and read-back
  output logic [NUM_MBIST-1:0]                o_mop_valid,
  input  logic [NUM_MBIST-1:0]                i_mop_ready,
  output mop_t                                o_mop,
  input  logic [NUM_MBIST-1:0]                i_rb_valid,
  input  logic [NUM_MBIST-1:0][DATA_W-1:0]    i_rb_data,

  // Lifecycle, boot and reset release
  output logic                                o_lc_valid,
  output logic                                o_lc_unlocked,
  output logic                                o_boot_done,
  output logic                                o_boot_error,
  output logic                                o_busy,
  output logic                                o_func_rst_n,

  // BIST scheduler: a batch with a March job runs
  input  logic                                i_prog_block,

  // Interrupt events
  output logic                                o_irq_crc,
  output logic                                o_irq_program
);

  // ---------------------------------------------------------------------------
  // Boot start, one cycle after reset release
  // ---------------------------------------------------------------------------
  logic boot_pending_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      boot_pending_r <= 1'b1;
    end else begin
      boot_pending_r <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Timing registers
  // ---------------------------------------------------------------------------
  logic [7:0]  t_read_r;
  logic [15:0] t_pulse_r;
  logic [15:0] t_recover_r;

  // ---------------------------------------------------------------------------
  // Sequencers
  // ---------------------------------------------------------------------------
  logic                       boot_cmd_valid;
  logic [FUSE_AW-1:0]         boot_cmd_addr;
  logic [NUM_MBIST-1:0]       boot_mop_valid;
  mop_t                       boot_mop;
  logic                       boot_busy;
  logic                       boot_done;
  logic                       boot_lc_valid;
  logic                       boot_lc_unlocked;
  logic                       boot_lc_consistent;
  logic                       boot_crc_error;
  logic                       boot_region_error;
  logic [7:0]                 blocks_found;
  logic [7:0]                 blocks_applied;
  logic [7:0]                 blocks_failed;
  logic [7:0]                 blocks_void;
  logic [FUSE_AW:0]           boot_next_free;

  logic                       prog_cmd_valid;
  logic                       prog_cmd_prog;
  logic [FUSE_AW-1:0]         prog_cmd_addr;
  logic [FUSE_BIT_W-1:0]      prog_cmd_bit;
  logic [NUM_MBIST-1:0]       prog_mop_valid;
  mop_t                       prog_mop;
  logic                       prog_busy;
  logic                       prog_done;
  prog_code_e                 prog_code;
  logic [FUSE_AW:0]           prog_next_free;
  logic [PAYLOAD_BITS_W-1:0]  prog_bits;
  logic                       prog_lc_valid;
  logic                       prog_lc_unlocked;
  logic                       start_program;
  logic                       start_lc_lock;

  logic                       port_cmd_valid;
  logic                       port_cmd_ready;
  logic                       port_cmd_prog;
  logic [FUSE_AW-1:0]         port_cmd_addr;
  logic [FUSE_BIT_W-1:0]      port_cmd_bit;
  logic                       port_rsp_valid;
  logic [DATA_W-1:0]          port_rsp_data;

  logic [FUSE_AW:0]           next_free_r;

  kd_fuse_boot u_boot (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_start          (boot_pending_r),
    .o_cmd_valid      (boot_cmd_valid),
    .i_cmd_ready      (port_cmd_ready && boot_busy),
    .o_cmd_addr       (boot_cmd_addr),
    .i_rsp_valid      (port_rsp_valid && boot_busy),
    .i_rsp_data       (port_rsp_data),
    .o_mop_valid      (boot_mop_valid),
    .i_mop_ready      (i_mop_ready),
    .o_mop            (boot_mop),
    .o_busy           (boot_busy),
    .o_done           (boot_done),
    .o_lc_valid       (boot_lc_valid),
    .o_lc_unlocked    (boot_lc_unlocked),
    .o_lc_consistent  (boot_lc_consistent),
    .o_crc_error      (boot_crc_error),
    .o_region_error   (boot_region_error),
    .o_blocks_found   (blocks_found),
    .o_blocks_applied (blocks_applied),
    .o_blocks_failed  (blocks_failed),
    .o_blocks_void    (blocks_void),
    .o_next_free      (boot_next_free)
  );

  kd_fuse_prog u_prog (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_start_program (start_program),
    .i_start_lc_lock (start_lc_lock),
    .i_next_free     (next_free_r),
    .o_cmd_valid     (prog_cmd_valid),
    .i_cmd_ready     (port_cmd_ready && prog_busy),
    .o_cmd_prog      (prog_cmd_prog),
    .o_cmd_addr      (prog_cmd_addr),
    .o_cmd_bit       (prog_cmd_bit),
    .i_rsp_valid     (port_rsp_valid && prog_busy),
    .i_rsp_data      (port_rsp_data),
    .o_mop_valid     (prog_mop_valid),
    .i_mop_ready     (i_mop_ready),
    .o_mop           (prog_mop),
    .i_rb_valid      (i_rb_valid),
    .i_rb_data       (i_rb_data),
    .o_busy          (prog_busy),
    .o_done          (prog_done),
    .o_code          (prog_code),
    .o_next_free     (prog_next_free),
    .o_payload_bits  (prog_bits),
    .o_lc_valid      (prog_lc_valid),
    .o_lc_unlocked   (prog_lc_unlocked)
  );

  kd_fuse_port u_port (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_t_read     (t_read_r),
    .i_t_pulse    (t_pulse_r),
    .i_t_recover  (t_recover_r),
    .i_cmd_valid  (port_cmd_valid),
    .o_cmd_ready  (port_cmd_ready),
    .i_cmd_prog   (port_cmd_prog),
    .i_cmd_addr   (port_cmd_addr),
    .i_cmd_bit    (port_cmd_bit),
    .o_rsp_valid  (port_rsp_valid),
    .o_rsp_data   (port_rsp_data),
    .o_fuse_addr  (o_fuse_addr),
    .o_fuse_bit   (o_fuse_bit),
    .o_fuse_read  (o_fuse_read),
    .o_fuse_prog  (o_fuse_prog),
    .i_fuse_rdata (i_fuse_rdata)
  );

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  logic [REG_OFFSET_W-1:0]               offset;
  logic [NUM_MASTERS-1:0][FUSE_AW-1:0]   array_addr_r;
  logic                                  window_wait_r;
  logic                                  window_cmd_r;
  reg_master_e                           window_master_r;
  logic                                  rsp_valid_r;
  reg_rsp_t                              rsp_r;
  logic                                  crc_sticky_r;
  logic                                  region_sticky_r;
  logic                                  prog_done_r;
  prog_code_e                            prog_code_r;
  logic [31:0]                           boot_cycles_r;
  logic                                  lc_read_r;
  logic                                  lc_consistent_r;
  logic                                  lc_unlocked_r;
  logic                                  func_rst_n_r;
  logic                                  busy;
  logic                                  write_ok;
  logic [DATA_W-1:0]                     status;
  logic [DATA_W-1:0]                     blocks;

  assign offset   = i_reg_req.addr[REG_OFFSET_W-1:0];
  assign busy     = boot_busy || prog_busy || boot_pending_r || window_wait_r;
  assign write_ok = i_reg_req.wstrb != '0;
  assign blocks   = {blocks_void, blocks_failed, blocks_applied, blocks_found};

  always_comb begin
    status                                  = '0;
    status[ST_BOOT_DONE_BIT]                = boot_done;
    status[ST_BOOT_BUSY_BIT]                = boot_busy || boot_pending_r;
    status[ST_CRC_ERROR_BIT]                = crc_sticky_r;
    status[ST_REGION_ERROR_BIT]             = region_sticky_r;
    // Busy covers the done pulse, the cycle before the code is held
    status[ST_PROG_BUSY_BIT]                = prog_busy || prog_done;
    status[ST_PROG_DONE_BIT]                = prog_done_r;
    status[ST_PROG_ERROR_BIT]               = prog_done_r && (prog_code_r != PROG_OK)
                                              && (prog_code_r != PROG_NOTHING);
    status[ST_PROG_CODE_LSB +: 4]           = prog_code_r;
  end

  // Program refusals answered at once; region full after counting is
  // reported through the status code.
  prog_code_e refuse_code;
  always_comb begin
    refuse_code = PROG_OK;
    if (i_lock) begin
      refuse_code = PROG_ERR_LOCKED;
    end else if (i_prog_block) begin
      refuse_code = PROG_ERR_BLOCKED;
    end else if (busy || !boot_done) begin
      refuse_code = PROG_ERR_BUSY;
    end else if (crc_sticky_r || region_sticky_r) begin
      refuse_code = PROG_ERR_CRC;
    end else if (32'(next_free_r) + 32'd3 > FUSE_WORDS) begin
      refuse_code = PROG_ERR_FULL;
    end
  end

  logic ctrl_write;
  assign ctrl_write = i_reg_valid && i_reg_req.write && (offset == FUSE_CTRL) && write_ok;
  assign start_program = ctrl_write && i_reg_req.wdata[CTRL_PROGRAM_BIT]
                         && (refuse_code == PROG_OK);
  assign start_lc_lock = ctrl_write && !i_reg_req.wdata[CTRL_PROGRAM_BIT]
                         && i_reg_req.wdata[CTRL_LC_LOCK_BIT]
                         && !i_lock && !busy && boot_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t_read_r        <= T_READ_DEFAULT;
      t_pulse_r       <= T_PULSE_DEFAULT;
      t_recover_r     <= T_RECOVER_DEFAULT;
      array_addr_r    <= '0;
      window_wait_r   <= 1'b0;
      window_cmd_r    <= 1'b0;
      window_master_r <= MASTER_APB;
      rsp_valid_r     <= 1'b0;
      rsp_r           <= '0;
      prog_done_r     <= 1'b0;
      prog_code_r     <= PROG_OK;
    end else begin
      rsp_valid_r <= 1'b0;
      rsp_r       <= '0;

      if (prog_done) begin
        prog_done_r <= 1'b1;
        prog_code_r <= prog_code;
      end

      // Window read completes when the macro answers
      if (window_wait_r && port_rsp_valid && !boot_busy && !prog_busy) begin
        window_wait_r                 <= 1'b0;
        rsp_valid_r                   <= 1'b1;
        rsp_r.rdata                   <= port_rsp_data;
        array_addr_r[window_master_r] <= array_addr_r[window_master_r] + FUSE_AW'(1);
      end
      if (window_cmd_r && port_cmd_ready) begin
        window_cmd_r <= 1'b0;
      end

      if (i_reg_valid) begin
        rsp_valid_r <= 1'b1;
        if (i_reg_req.write) begin
          case (offset)
            FUSE_CTRL: begin
              if (i_reg_req.wdata[CTRL_PROGRAM_BIT]) begin
                rsp_r.error <= (refuse_code != PROG_OK);
                if (refuse_code != PROG_OK) begin
                  prog_done_r <= 1'b1;
                  prog_code_r <= refuse_code;
                end
              end else if (i_reg_req.wdata[CTRL_LC_LOCK_BIT]) begin
                rsp_r.error <= !start_lc_lock;
              end else if (i_reg_req.wdata[CTRL_CLEAR_BIT]) begin
                prog_done_r <= 1'b0;
                prog_code_r <= PROG_OK;
              end
            end
            FUSE_T_READ: begin
              if (busy) begin
                rsp_r.error <= 1'b1;
              end else if (i_reg_req.wstrb[0]) begin
                t_read_r <= i_reg_req.wdata[7:0];
              end
            end
            FUSE_T_PULSE: begin
              if (busy) begin
                rsp_r.error <= 1'b1;
              end else begin
                if (i_reg_req.wstrb[0]) t_pulse_r[7:0]  <= i_reg_req.wdata[7:0];
                if (i_reg_req.wstrb[1]) t_pulse_r[15:8] <= i_reg_req.wdata[15:8];
              end
            end
            FUSE_T_RECOVER: begin
              if (busy) begin
                rsp_r.error <= 1'b1;
              end else begin
                if (i_reg_req.wstrb[0]) t_recover_r[7:0]  <= i_reg_req.wdata[7:0];
                if (i_reg_req.wstrb[1]) t_recover_r[15:8] <= i_reg_req.wdata[15:8];
              end
            end
            FUSE_ARRAY_ADDR: begin
              array_addr_r[i_reg_req.master] <= i_reg_req.wdata[FUSE_AW-1:0];
            end
            default: rsp_r.error <= 1'b1;
          endcase
        end else begin
          case (offset)
            FUSE_CTRL:        rsp_r.rdata <= '0;
            FUSE_STATUS:      rsp_r.rdata <= status;
            FUSE_BOOT_CYCLES: rsp_r.rdata <= boot_cycles_r;
            FUSE_BLOCKS:      rsp_r.rdata <= blocks;
            FUSE_NEXT_FREE:   rsp_r.rdata <= 32'(next_free_r);
            FUSE_T_READ:      rsp_r.rdata <= 32'(t_read_r);
            FUSE_T_PULSE:     rsp_r.rdata <= 32'(t_pulse_r);
            FUSE_T_RECOVER:   rsp_r.rdata <= 32'(t_recover_r);
            FUSE_ARRAY_ADDR:  rsp_r.rdata <= 32'(array_addr_r[i_reg_req.master]);
            FUSE_LIFECYCLE:   rsp_r.rdata <= {29'd0, lc_unlocked_r, lc_consistent_r, lc_read_r};
            FUSE_PROG_BITS:   rsp_r.rdata <= 32'(prog_bits);
            FUSE_ARRAY_DATA: begin
              if (busy) begin
                rsp_r.error <= 1'b1;
              end else begin
                // The answer waits for the macro
                rsp_valid_r     <= 1'b0;
                window_wait_r   <= 1'b1;
                window_cmd_r    <= 1'b1;
                window_master_r <= i_reg_req.master;
              end
            end
            default: rsp_r.error <= 1'b1;
          endcase
        end
      end
    end
  end

  assign o_reg_rsp_valid = rsp_valid_r;
  assign o_reg_rsp       = rsp_r;

  // ---------------------------------------------------------------------------
  // Port and op-bus selection
  // ---------------------------------------------------------------------------
  always_comb begin
    port_cmd_valid = 1'b0;
    port_cmd_prog  = 1'b0;
    port_cmd_addr  = array_addr_r[window_master_r];
    port_cmd_bit   = '0;
    if (boot_busy) begin
      port_cmd_valid = boot_cmd_valid;
      port_cmd_addr  = boot_cmd_addr;
    end else if (prog_busy) begin
      port_cmd_valid = prog_cmd_valid;
      port_cmd_prog  = prog_cmd_prog;
      port_cmd_addr  = prog_cmd_addr;
      port_cmd_bit   = prog_cmd_bit;
    end else begin
      port_cmd_valid = window_cmd_r;
    end
  end

  assign o_mop_valid = boot_busy ? boot_mop_valid : (prog_busy ? prog_mop_valid : '0);
  assign o_mop       = boot_busy ? boot_mop : prog_mop;

  // ---------------------------------------------------------------------------
  // Boot status, lifecycle and reset release
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_sticky_r    <= 1'b0;
      region_sticky_r <= 1'b0;
      boot_cycles_r   <= '0;
      lc_read_r       <= 1'b0;
      lc_consistent_r <= 1'b0;
      lc_unlocked_r   <= 1'b0;
      func_rst_n_r    <= 1'b0;
      next_free_r     <= (FUSE_AW + 1)'(REPAIR_BASE);
    end else begin
      if (boot_crc_error) begin
        crc_sticky_r <= 1'b1;
      end
      if (boot_region_error) begin
        region_sticky_r <= 1'b1;
      end
      if (!boot_done) begin
        boot_cycles_r <= boot_cycles_r + 32'd1;
      end
      if (boot_lc_valid) begin
        lc_read_r       <= 1'b1;
        lc_consistent_r <= boot_lc_consistent;
        lc_unlocked_r   <= boot_lc_unlocked;
      end
      if (prog_lc_valid) begin
        lc_unlocked_r <= prog_lc_unlocked;
      end
      // The reset release is boot done one cycle late, so it also marks the
      // first cycle of boot done
      func_rst_n_r <= boot_done;
      if (boot_done && !func_rst_n_r) begin
        next_free_r <= boot_next_free;
      end
      if (prog_done) begin
        next_free_r <= prog_next_free;
      end
    end
  end

  assign o_lc_valid    = boot_lc_valid || prog_lc_valid;
  assign o_lc_unlocked = boot_lc_valid ? boot_lc_unlocked : prog_lc_unlocked;
  assign o_boot_done   = boot_done;
  assign o_boot_error  = crc_sticky_r || region_sticky_r;
  assign o_busy        = boot_busy || prog_busy || boot_pending_r;
  assign o_func_rst_n  = func_rst_n_r;
  assign o_irq_crc     = boot_crc_error || boot_region_error;
  assign o_irq_program = prog_done;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_boot_prog_exclusive : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(boot_busy && prog_busy));
  a_reset_held_until_boot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !boot_done |-> !o_func_rst_n);
  a_no_program_blocked : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_prog_block |-> !start_program);
  a_mop_while_busy : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mop_valid != '0) |-> o_busy);
`endif

endmodule
