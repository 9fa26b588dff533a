// =============================================================================
// kd_proc_shift.sv : shift engine, compare and capture buffer writes
// =============================================================================

module kd_proc_shift
  import kd_pkg::*;
  import kd_proc_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,

  // Command
  input  logic                     i_start,
  input  shift_mode_e              i_mode,
  input  shift_target_e            i_target,
  input  logic [DATA_W-1:0]        i_nbits,
  input  logic                     i_compare,
  input  logic                     i_capture,
  input  logic                     i_exit,
  input  logic                     i_abort,
  output logic                     o_busy,
  output logic                     o_mismatch,

  // Chunks from the program
  input  logic                     i_chunk_valid,
  output logic                     o_chunk_ready,
  /* verilator lint_off UNUSEDSIGNAL */
  // The last flag only frames payload
  input  chunk_t                   i_chunk,
  /* verilator lint_on UNUSEDSIGNAL */

  // External target
  output logic                     o_xbit_valid,
  input  logic                     i_xbit_ready,
  input  logic                     i_xsmp_valid,
  input  logic                     i_xsmp_data,
  input  logic                     i_xidle,

  // Chain target
  output logic                     o_cbit_valid,
  input  logic                     i_cbit_ready,
  output logic [CHAIN_PORT_W-1:0]  o_cport,
  input  logic                     i_csmp_valid,
  input  logic                     i_csmp_data,
  input  logic                     i_cidle,

  output tbit_t                    o_bit,

  // Capture buffer write port and pointer
  output logic                     o_cap_wen,
  output logic [CAPBUF_AW-1:0]     o_cap_waddr,
  output logic [DATA_W-1:0]        o_cap_wdata,
  input  logic                     i_wptr_wr,
  input  logic [CAPBUF_AW-1:0]     i_wptr_data,
  output logic [CAPBUF_AW-1:0]     o_wptr
);

  localparam logic [BIT_IDX_W-1:0] IDX_LAST = BIT_IDX_W'(DATA_W - 1);
  localparam int unsigned          EM_W     = 2 * DATA_W;

  // Command registers
  shift_mode_e              mode_r;
  logic                     ext_r;
  logic [CHAIN_PORT_W-1:0]  port_r;
  logic                     compare_r;
  logic                     capture_r;
  logic                     exit_r;

  // Launch side
  logic                     l_active_r;
  logic [DATA_W-1:0]        l_left_r;
  logic [BIT_IDX_W-1:0]     l_idx_r;
  logic                     l_have_r;
  logic [DATA_W-1:0]        l_stim_r;
  logic                     l_needs_data;
  logic                     l_bit_valid;
  logic                     l_bit_ready;
  logic                     l_fire;
  logic                     l_last_bit;
  logic                     l_chunk_end;
  logic                     l_load;
  logic                     l_pop;

  // Expected and mask words between the two sides
  logic                     em_push;
  logic                     em_ready;
  logic                     em_valid;
  logic                     em_pop;
  logic [EM_W-1:0]          em_data;

  // Sample side
  logic                     s_active_r;
  logic [DATA_W-1:0]        s_left_r;
  logic [BIT_IDX_W-1:0]     s_idx_r;
  logic                     s_have_r;
  logic [DATA_W-1:0]        s_expect_r;
  logic [DATA_W-1:0]        s_mask_r;
  logic [DATA_W-1:0]        s_cap_r;
  logic [DATA_W-1:0]        s_cap_word;
  logic                     s_smp_valid;
  logic                     s_smp_data;
  logic                     s_fire;
  logic                     s_last_bit;
  logic                     s_chunk_end;
  logic                     s_load;
  logic                     s_miss;
  logic                     s_stop;

  // Outputs
  logic                     miss_r;
  logic                     tail_r;
  logic                     cap_wen_r;
  logic [CAPBUF_AW-1:0]     cap_waddr_r;
  logic [DATA_W-1:0]        cap_wdata_r;
  logic [CAPBUF_AW-1:0]     wptr_r;

  // ---------------------------------------------------------------------------
  // Command
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r    <= SMODE_SHIFT;
      ext_r     <= 1'b1;
      port_r    <= '0;
      compare_r <= 1'b0;
      capture_r <= 1'b0;
      exit_r    <= 1'b0;
    end else if (i_start) begin
      mode_r    <= i_mode;
      ext_r     <= (i_target == TARGET_EXT);
      port_r    <= CHAIN_PORT_W'(i_target - TARGET_CHAIN0);
      compare_r <= i_compare && (i_mode == SMODE_SHIFT);
      capture_r <= i_capture && (i_mode == SMODE_SHIFT);
      exit_r    <= i_exit;
    end
  end

  // ---------------------------------------------------------------------------
  // Launch side
  // ---------------------------------------------------------------------------
  assign l_needs_data = (mode_r != SMODE_CLOCK);
  assign l_bit_valid  = l_active_r && !i_abort && (l_have_r || !l_needs_data);
  assign l_bit_ready  = ext_r ? i_xbit_ready : i_cbit_ready;
  assign l_fire       = l_bit_valid && l_bit_ready;
  assign l_last_bit   = (l_left_r == DATA_W'(1));
  assign l_chunk_end  = (l_idx_r == IDX_LAST) || l_last_bit;

  // Load the next chunk in the cycle that sends the last bit of this one,
  // so a chain port never idles between chunks
  assign l_load = l_active_r && !i_abort && l_needs_data &&
                  (!l_have_r || (l_fire && l_chunk_end && !l_last_bit));
  assign l_pop  = l_load && i_chunk_valid && ((mode_r != SMODE_SHIFT) || em_ready);

  assign o_chunk_ready = l_pop;
  assign em_push       = l_pop && (mode_r == SMODE_SHIFT);
  assign o_xbit_valid  = l_bit_valid && ext_r;
  assign o_cbit_valid  = l_bit_valid && !ext_r;
  assign o_cport       = port_r;

  always_comb begin
    o_bit        = '0;
    o_bit.sample = (mode_r == SMODE_SHIFT);
    o_bit.scan   = (mode_r == SMODE_SHIFT);
    case (mode_r)
      SMODE_SHIFT: begin
        o_bit.data = l_stim_r[0];
        o_bit.tms  = exit_r && l_last_bit;
      end
      SMODE_TMS: begin
        o_bit.tms = l_stim_r[0];
      end
      default: begin
        o_bit.tms = 1'b0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l_active_r <= 1'b0;
      l_left_r   <= '0;
      l_idx_r    <= '0;
      l_have_r   <= 1'b0;
    end else if (i_abort) begin
      l_active_r <= 1'b0;
      l_have_r   <= 1'b0;
    end else if (i_start) begin
      l_active_r <= (i_nbits != '0);
      l_left_r   <= i_nbits;
      l_idx_r    <= '0;
      l_have_r   <= 1'b0;
    end else begin
      if (l_fire) begin
        l_left_r <= l_left_r - DATA_W'(1);
        l_idx_r  <= l_idx_r + BIT_IDX_W'(1);
        if (l_last_bit) begin
          l_active_r <= 1'b0;
        end
        if (l_chunk_end) begin
          l_have_r <= 1'b0;
        end
      end
      if (l_pop) begin
        l_have_r <= 1'b1;
        l_idx_r  <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (l_pop) begin
      l_stim_r <= i_chunk.stim;
    end else if (l_fire) begin
      l_stim_r <= {1'b0, l_stim_r[DATA_W-1:1]};
    end
  end

  // Occupancy is not needed, the two sides pace each other
  /* verilator lint_off PINCONNECTEMPTY */
  kd_fifo #(
    .WIDTH (EM_W),
    .DEPTH (2)
  ) u_em_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_flush (s_stop),
    .i_valid (em_push),
    .o_ready (em_ready),
    .i_data  ({i_chunk.expect_w, i_chunk.mask}),
    .o_valid (em_valid),
    .i_ready (em_pop),
    .o_data  (em_data),
    .o_count (),
    .o_free  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Sample side
  // ---------------------------------------------------------------------------
  // An abort stops only the launch side. Samples of bits already sent are
  // still compared and can complete a chunk, and the sample side stops once
  // both targets are idle, dropping a partial chunk.
  assign s_smp_valid = ext_r ? i_xsmp_valid : i_csmp_valid;
  assign s_smp_data  = ext_r ? i_xsmp_data : i_csmp_data;
  assign s_stop      = i_abort && i_xidle && i_cidle;
  assign s_fire      = s_active_r && s_have_r && s_smp_valid;
  assign s_last_bit  = (s_left_r == DATA_W'(1));
  assign s_chunk_end = (s_idx_r == IDX_LAST) || s_last_bit;
  assign s_load      = s_active_r && (!s_have_r || (s_fire && s_chunk_end && !s_last_bit));
  assign em_pop      = s_load && em_valid;
  assign s_miss      = s_fire && compare_r && s_mask_r[0] && (s_smp_data != s_expect_r[0]);

  always_comb begin
    s_cap_word          = s_cap_r;
    s_cap_word[s_idx_r] = s_smp_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_active_r <= 1'b0;
      s_left_r   <= '0;
      s_idx_r    <= '0;
      s_have_r   <= 1'b0;
      s_cap_r    <= '0;
    end else if (s_stop) begin
      s_active_r <= 1'b0;
      s_have_r   <= 1'b0;
      s_cap_r    <= '0;
    end else if (i_start) begin
      s_active_r <= (i_nbits != '0) && (i_mode == SMODE_SHIFT);
      s_left_r   <= i_nbits;
      s_idx_r    <= '0;
      s_have_r   <= 1'b0;
      s_cap_r    <= '0;
    end else begin
      if (s_fire) begin
        s_left_r <= s_left_r - DATA_W'(1);
        s_idx_r  <= s_idx_r + BIT_IDX_W'(1);
        s_cap_r  <= s_cap_word;
        if (s_last_bit) begin
          s_active_r <= 1'b0;
        end
        if (s_chunk_end) begin
          s_have_r <= 1'b0;
          s_cap_r  <= '0;
        end
      end
      if (em_pop) begin
        s_have_r <= 1'b1;
        s_idx_r  <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (em_pop) begin
      s_expect_r <= em_data[DATA_W+:DATA_W];
      s_mask_r   <= em_data[0+:DATA_W];
    end else if (s_fire) begin
      s_expect_r <= {1'b0, s_expect_r[DATA_W-1:1]};
      s_mask_r   <= {1'b0, s_mask_r[DATA_W-1:1]};
    end
  end

  // ---------------------------------------------------------------------------
  // Capture buffer and mismatch
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      miss_r      <= 1'b0;
      tail_r      <= 1'b0;
      cap_wen_r   <= 1'b0;
      cap_waddr_r <= '0;
      wptr_r      <= '0;
    end else begin
      miss_r    <= s_miss;
      tail_r    <= s_fire && s_last_bit;
      cap_wen_r <= s_fire && s_chunk_end && capture_r;
      if (i_wptr_wr) begin
        wptr_r <= i_wptr_data;
      end else if (s_fire && s_chunk_end && capture_r) begin
        cap_waddr_r <= wptr_r;
        wptr_r      <= wptr_r + CAPBUF_AW'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s_fire && s_chunk_end) begin
      cap_wdata_r <= s_cap_word;
    end
  end

  assign o_cap_wen   = cap_wen_r;
  assign o_cap_waddr = cap_waddr_r;
  assign o_cap_wdata = cap_wdata_r;
  assign o_wptr      = wptr_r;
  assign o_mismatch  = miss_r;
  // The tail cycle makes the end independent of capture and mismatch
  assign o_busy      = l_active_r || s_active_r || tail_r || cap_wen_r || miss_r ||
                       !i_xidle || !i_cidle;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_lost_sample : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s_active_r && s_smp_valid) |-> s_have_r);
  a_start_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !(l_active_r || s_active_r));
  a_no_wptr_race : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wptr_wr |-> !s_active_r);
`endif

endmodule
