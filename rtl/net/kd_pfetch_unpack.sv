// =============================================================================
// kd_pfetch_unpack.sv : pattern beats to payload words, abort on error
// =============================================================================

module kd_pfetch_unpack
  import kd_pkg::*;
  import kd_net_pkg::*;
(
  input  logic                         i_clk,
  input  logic                         i_rst_n,
  input  logic                         i_run,

  // Packet records, one per descriptor
  input  logic                         i_pkt_valid,
  output logic                         o_pkt_ready,
  input  logic [WORD_IDX_W-1:0]        i_pkt_offset,
  input  logic [PKT_LEN_W-1:0]         i_pkt_length,

  // Pattern buffer read port
  input  logic                         i_pbuf_avail,
  output logic                         o_pbuf_ren,
  input  logic [AXI_DATA_W-1:0]        i_pbuf_rdata,

  // Root side
  input  logic                         i_req_open,
  output logic                         o_valid,
  input  logic                         i_ready,
  output flit_t                        o_flit,

  output logic                         o_pkt_open,
  output logic                         o_busy
);

  localparam int unsigned BQ_CNT_W = $clog2(BEAT_QUEUE_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Beat queue behind the RAM read
  // ---------------------------------------------------------------------------
  logic                        rd_inflight_r;
  logic                        bq_valid;
  logic                        bq_pop;
  logic [AXI_DATA_W-1:0]       bq_data;
  logic [BQ_CNT_W-1:0]         bq_count;
  logic [BQ_CNT_W-1:0]         bq_free;
  logic                        bq_ready_unused;

  assign o_pbuf_ren = i_run && i_pbuf_avail
                   && ((BQ_CNT_W'(rd_inflight_r) + bq_count) < BQ_CNT_W'(BEAT_QUEUE_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_inflight_r <= 1'b0;
    end else begin
      rd_inflight_r <= o_pbuf_ren;
    end
  end

  kd_fifo #(
    .WIDTH (AXI_DATA_W),
    .DEPTH (BEAT_QUEUE_DEPTH)
  ) u_beat_q (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_flush (!i_run),
    .i_valid (rd_inflight_r && i_run),
    .o_ready (bq_ready_unused),
    .i_data  (i_pbuf_rdata),
    .o_valid (bq_valid),
    .i_ready (bq_pop),
    .o_data  (bq_data),
    .o_count (bq_count),
    .o_free  (bq_free)
  );

  // ---------------------------------------------------------------------------
  // Word sequencer
  // ---------------------------------------------------------------------------
  logic                    active_r;
  logic [PKT_LEN_W-1:0]    left_r;
  logic [WORD_IDX_W-1:0]   widx_r;
  logic                    out_valid_r;
  flit_t                   out_flit_r;
  logic                    open_r;

  logic                    out_take;
  logic                    out_free;
  logic                    word_load;
  logic                    word_last;
  logic                    pkt_start;

  assign out_take  = out_valid_r && i_ready;
  assign out_free  = !out_valid_r || out_take;
  assign word_load = i_run && active_r && bq_valid && out_free;
  assign word_last = (left_r == PKT_LEN_W'(1));
  assign bq_pop    = word_load && (word_last || (widx_r == WORD_IDX_W'(BEAT_WORDS - 1)));
  assign pkt_start = i_run && !active_r && i_pkt_valid;
  assign o_pkt_ready = pkt_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      left_r   <= '0;
      widx_r   <= '0;
    end else if (!i_run) begin
      active_r <= 1'b0;
    end else if (pkt_start) begin
      active_r <= (i_pkt_length != '0);
      left_r   <= i_pkt_length;
      widx_r   <= i_pkt_offset;
    end else if (word_load) begin
      left_r <= left_r - PKT_LEN_W'(1);
      widx_r <= word_last ? '0 : widx_r + WORD_IDX_W'(1);
      if (word_last) begin
        active_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output flit and abort
  // ---------------------------------------------------------------------------
  // Outside the run state a word already presented for an open packet is
  // still sent, then one abort flit ends the packet. A word presented for a
  // packet the root has not accepted is withdrawn.
  flit_t word_flit;
  flit_t abort_flit;

  always_comb begin
    word_flit       = '0;
    word_flit.data  = bq_data[widx_r*DATA_W +: DATA_W];
    word_flit.last  = word_last;
    abort_flit       = '0;
    abort_flit.last  = 1'b1;
    abort_flit.abort = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_flit_r  <= '0;
    end else if (i_run) begin
      if (word_load) begin
        out_valid_r <= 1'b1;
        out_flit_r  <= word_flit;
      end else if (out_take) begin
        out_valid_r <= 1'b0;
      end
    end else if (out_take && out_flit_r.last) begin
      out_valid_r <= 1'b0;
    end else if (out_valid_r && !out_take && open_r) begin
      out_valid_r <= 1'b1;
    end else if (open_r) begin
      out_valid_r <= 1'b1;
      out_flit_r  <= abort_flit;
    end else begin
      out_valid_r <= 1'b0;
    end
  end

  // Open from request acceptance until the last or abort flit is taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (i_req_open) begin
      open_r <= 1'b1;
    end else if (out_take && out_flit_r.last) begin
      open_r <= 1'b0;
    end
  end

  assign o_valid    = out_valid_r;
  assign o_flit     = out_flit_r;
  assign o_pkt_open = open_r;
  assign o_busy     = active_r || out_valid_r || open_r || bq_valid || rd_inflight_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_out_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (out_valid_r && !i_ready && i_run) |=> (out_valid_r && $stable(out_flit_r)));
  a_no_open_overlap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_open |-> !open_r);
  a_bq_never_full_push : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rd_inflight_r && i_run) |-> (bq_free != '0));
`endif

endmodule
