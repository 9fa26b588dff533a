// =============================================================================
// kd_proc_stream.sv : program word reader feeding shift and inline data
// =============================================================================

module kd_proc_stream
  import kd_pkg::*;
  import kd_proc_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  input  logic                 i_start,
  input  stream_mode_e         i_mode,
  input  logic [PC_W-1:0]      i_addr,
  input  logic [DATA_W-1:0]    i_count,
  input  logic                 i_flush,
  output logic                 o_busy,

  // Program SRAM read port, one word per cycle
  output logic                 o_ram_en,
  output logic [PROG_AW-1:0]   o_ram_addr,
  input  logic [DATA_W-1:0]    i_ram_rdata,

  // Chunks
  output logic                 o_valid,
  input  logic                 i_ready,
  output chunk_t               o_chunk
);

  localparam int unsigned FIFO_CNT_W = $clog2(CHUNK_FIFO_DEPTH + 1);
  localparam logic [1:0]  SUB_STIM   = 2'd0;
  localparam logic [1:0]  SUB_EXPECT = 2'd1;
  localparam logic [1:0]  SUB_LAST   = 2'd2;

  stream_mode_e         mode_r;
  logic                 active_r;
  logic [PC_W-1:0]      addr_r;
  logic [DATA_W-1:0]    left_r;
  logic [1:0]           sub_r;
  logic                 rd_pend_r;
  logic [1:0]           rd_sub_r;
  logic                 rd_final_r;
  logic                 rd_last_r;
  logic [DATA_W-1:0]    stim_r;
  logic [DATA_W-1:0]    expect_r;
  logic                 word_final;
  logic                 issue;
  logic                 push;
  chunk_t               push_chunk;
  logic [FIFO_CNT_W-1:0] fifo_free;
  logic [FIFO_CNT_W-1:0] free_needed;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  // Only the word that completes a chunk pushes, and one read is in flight
  // at most, so a final word issues only when the FIFO keeps a slot for it
  // beyond the one an earlier final read already holds.
  assign word_final  = (mode_r != STREAM_COMPARE) || (sub_r == SUB_LAST);
  assign free_needed = (rd_pend_r && rd_final_r) ? FIFO_CNT_W'(2) : FIFO_CNT_W'(1);
  assign issue       = active_r && !i_flush && (!word_final || (fifo_free >= free_needed));
  assign o_ram_en    = issue;
  assign o_ram_addr  = addr_r[PROG_AW-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r     <= STREAM_PLAIN;
      active_r   <= 1'b0;
      addr_r     <= '0;
      left_r     <= '0;
      sub_r      <= '0;
      rd_pend_r  <= 1'b0;
      rd_sub_r   <= '0;
      rd_final_r <= 1'b0;
      rd_last_r  <= 1'b0;
    end else if (i_flush) begin
      active_r  <= 1'b0;
      rd_pend_r <= 1'b0;
    end else begin
      rd_pend_r  <= issue;
      rd_sub_r   <= sub_r;
      rd_final_r <= word_final;
      rd_last_r  <= word_final && (left_r == DATA_W'(1));
      if (i_start) begin
        mode_r   <= i_mode;
        active_r <= (i_count != '0);
        addr_r   <= i_addr;
        left_r   <= i_count;
        sub_r    <= '0;
      end else if (issue) begin
        addr_r <= addr_r + PC_W'(1);
        if (word_final) begin
          sub_r  <= '0;
          left_r <= left_r - DATA_W'(1);
          if (left_r == DATA_W'(1)) begin
            active_r <= 1'b0;
          end
        end else begin
          sub_r <= sub_r + 2'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chunk assembly
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (rd_pend_r && (rd_sub_r == SUB_STIM)) begin
      stim_r <= i_ram_rdata;
    end
    if (rd_pend_r && (rd_sub_r == SUB_EXPECT)) begin
      expect_r <= i_ram_rdata;
    end
  end

  always_comb begin
    push_chunk = '0;
    push       = rd_pend_r && rd_final_r && !i_flush;
    if (mode_r == STREAM_COMPARE) begin
      push_chunk.stim     = stim_r;
      push_chunk.expect_w = expect_r;
      push_chunk.mask     = i_ram_rdata;
    end else begin
      push_chunk.stim = i_ram_rdata;
    end
    push_chunk.last = rd_last_r;
  end

  // Issue reserves space, so ready and occupancy are not needed
  /* verilator lint_off PINCONNECTEMPTY */
  kd_fifo #(
    .WIDTH (CHUNK_W),
    .DEPTH (CHUNK_FIFO_DEPTH)
  ) u_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_flush (i_flush),
    .i_valid (push),
    .o_ready (),
    .i_data  (push_chunk),
    .o_valid (o_valid),
    .i_ready (i_ready),
    .o_data  (o_chunk),
    .o_count (),
    .o_free  (fifo_free)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_busy = active_r || rd_pend_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_push_has_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |-> (fifo_free != '0));
  a_in_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> !addr_r[PC_W-1]);
  a_start_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !o_busy);
`endif

endmodule
