// =============================================================================
// kd_pfetch.sv : pattern fetch, AXI4 read master to the network root
// =============================================================================

module kd_pfetch
  import kd_pkg::*;
  import kd_net_pkg::*;
#(
  parameter int unsigned  MAX_OUTSTANDING = AXI_MAX_OUTSTANDING,
  parameter int unsigned  BUFFER_DEPTH    = PBUF_DEPTH,
  localparam int unsigned BURST_CNT_W     = $clog2(MAX_OUTSTANDING + 1),
  localparam int unsigned BUFFER_AW       = $clog2(BUFFER_DEPTH),
  localparam int unsigned BUFFER_CNT_W    = BUFFER_AW + 1
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_lock,

  // FETCH register block
  input  logic                       i_reg_valid,
  input  reg_req_t                   i_reg_req,
  output logic                       o_reg_rsp_valid,
  output reg_rsp_t                   o_reg_rsp,

  // Descriptors from the processor
  input  logic                       i_desc_valid,
  output logic                       o_desc_ready,
  input  fetch_desc_t                i_desc,
  output logic                       o_idle,
  output logic                       o_error,
  output logic                       o_irq_error,

  // AXI4 read master
  output logic                       o_arvalid,
  input  logic                       i_arready,
  output logic [AXI_ID_W-1:0]        o_arid,
  output logic [AXI_ADDR_W-1:0]      o_araddr,
  output logic [7:0]                 o_arlen,
  output logic [2:0]                 o_arsize,
  output logic [1:0]                 o_arburst,
  output logic [3:0]                 o_arcache,
  output logic [2:0]                 o_arprot,
  input  logic                       i_rvalid,
  output logic                       o_rready,
  input  logic [AXI_ID_W-1:0]        i_rid,
  input  logic [AXI_DATA_W-1:0]      i_rdata,
  input  logic [1:0]                 i_rresp,
  input  logic                       i_rlast,

  // Packets to the root
  output logic                       o_req_valid,
  input  logic                       i_req_ready,
  output pkt_req_t                   o_req,
  output logic                       o_valid,
  input  logic                       i_ready,
  output flit_t                      o_flit
);

  // ===========================================================================
  // State
  // ===========================================================================
  fetch_state_e state_r;
  logic         live_r;
  logic         run;
  logic         idle;
  logic         rd_error;
  logic         fmt_error;
  logic         lock_abort;
  logic         clear_error;

  assign run = (state_r == FETCH_RUN);

  // Ports stay closed during reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Descriptor queue
  // ===========================================================================
  logic                  dq_ready;
  logic                  dq_valid;
  logic                  dq_pop;
  fetch_desc_t           dq_desc;
  logic [DESC_CNT_W-1:0] dq_count;
  logic [DESC_CNT_W-1:0] dq_free_unused;
  logic                  desc_push;

  assign o_desc_ready = live_r && run && !i_lock && dq_ready;
  assign desc_push    = i_desc_valid && o_desc_ready;

  // A descriptor has no mask field, so DEST_MASK stops the pattern
  assign fmt_error    = desc_push && (i_desc.spec.dest_mode == DEST_MASK);

  kd_fifo #(
    .WIDTH ($bits(fetch_desc_t)),
    .DEPTH (DESC_QUEUE_DEPTH)
  ) u_desc_q (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_flush (!run),
    .i_valid (desc_push && !fmt_error),
    .o_ready (dq_ready),
    .i_data  (i_desc),
    .o_valid (dq_valid),
    .i_ready (dq_pop),
    .o_data  (dq_desc),
    .o_count (dq_count),
    .o_free  (dq_free_unused)
  );

  // ===========================================================================
  // Request and unpack records
  // ===========================================================================
  localparam int unsigned PQ_W = $bits(pkt_req_t);
  localparam int unsigned UQ_W = WORD_IDX_W + PKT_LEN_W;
  localparam int unsigned PQ_CNT_W = $clog2(PKT_QUEUE_DEPTH + 1);

  logic                 pq_ready;
  logic                 pq_valid;
  pkt_req_t             pq_req;
  pkt_req_t             dq_req;
  logic                 uq_ready;
  logic                 uq_valid;
  logic                 uq_pop;
  logic [UQ_W-1:0]      uq_data;
  logic [PQ_CNT_W-1:0]  pq_count_unused;
  logic [PQ_CNT_W-1:0]  pq_free_unused;
  logic [PQ_CNT_W-1:0]  uq_count_unused;
  logic [PQ_CNT_W-1:0]  uq_free_unused;
  logic                 req_take;

  always_comb begin
    dq_req        = '0;
    dq_req.spec   = dq_desc.spec;
    dq_req.length = dq_desc.length;
  end

  kd_fifo #(
    .WIDTH (PQ_W),
    .DEPTH (PKT_QUEUE_DEPTH)
  ) u_req_q (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_flush (!run),
    .i_valid (dq_pop),
    .o_ready (pq_ready),
    .i_data  (dq_req),
    .o_valid (pq_valid),
    .i_ready (req_take),
    .o_data  (pq_req),
    .o_count (pq_count_unused),
    .o_free  (pq_free_unused)
  );

  kd_fifo #(
    .WIDTH (UQ_W),
    .DEPTH (PKT_QUEUE_DEPTH)
  ) u_unpack_q (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_flush (!run),
    .i_valid (dq_pop),
    .o_ready (uq_ready),
    .i_data  ({dq_desc.addr[AXI_BEAT_SHIFT-1:WORD_SHIFT], dq_desc.length}),
    .o_valid (uq_valid),
    .i_ready (uq_pop),
    .o_data  (uq_data),
    .o_count (uq_count_unused),
    .o_free  (uq_free_unused)
  );

  assign o_req_valid = run && pq_valid;
  assign o_req       = pq_req;
  assign req_take    = o_req_valid && i_req_ready;

  // ===========================================================================
  // Burst generator
  // ===========================================================================
  logic                     ag_active_r;
  logic [BEAT_ADDR_W-1:0]   ag_addr_r;
  logic [DESC_BEATS_W-1:0]  ag_beats_r;
  logic [DESC_BEATS_W-1:0]  desc_beats;
  logic [PAGE_BEAT_W:0]     page_left;
  logic [BURST_LEN_W-1:0]   burst_len;
  logic                     arvalid_r;
  logic [AXI_ADDR_W-1:0]    araddr_r;
  logic [7:0]               arlen_r;
  logic                     ar_issue;
  logic                     ar_slot_free;
  logic                     bf_ready;
  logic                     bf_valid;
  logic                     bf_pop;
  logic [BEAT_ADDR_W-1:0]   bf_addr;
  logic [BURST_CNT_W-1:0]   bf_count;
  logic [BURST_CNT_W-1:0]   bf_free_unused;
  logic [BUFFER_CNT_W-1:0]  free_r;

  // Beats of a descriptor: ceil((word offset + length) / 4), none for length 0
  assign desc_beats = (dq_desc.length == '0) ? '0
                    : DESC_BEATS_W'(({1'b0, dq_desc.length}
                      + (PKT_LEN_W + 1)'(dq_desc.addr[AXI_BEAT_SHIFT-1:WORD_SHIFT])
                      + (PKT_LEN_W + 1)'(BEAT_WORDS - 1)) >> WORD_IDX_W);

  assign dq_pop = run && !i_lock && !ag_active_r && dq_valid && pq_ready && uq_ready;

  // Burst: fewest of the beats left, 16 and the beats to the 4 KB boundary
  always_comb begin
    page_left = (PAGE_BEAT_W + 1)'(PAGE_BEATS) - (PAGE_BEAT_W + 1)'(ag_addr_r[PAGE_BEAT_W-1:0]);
    burst_len = BURST_LEN_W'(AXI_MAX_BEATS);
    if (ag_beats_r < DESC_BEATS_W'(AXI_MAX_BEATS)) begin
      burst_len = BURST_LEN_W'(ag_beats_r);
    end
    if (page_left < (PAGE_BEAT_W + 1)'(burst_len)) begin
      burst_len = BURST_LEN_W'(page_left);
    end
  end

  assign ar_slot_free = !arvalid_r || i_arready;
  assign ar_issue     = run && !i_lock && ag_active_r && ar_slot_free && bf_ready
                     && (free_r >= BUFFER_CNT_W'(burst_len));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ag_active_r <= 1'b0;
      ag_addr_r   <= '0;
      ag_beats_r  <= '0;
    end else if (!run) begin
      ag_active_r <= 1'b0;
    end else if (dq_pop) begin
      ag_active_r <= (desc_beats != '0);
      ag_addr_r   <= dq_desc.addr[AXI_ADDR_W-1:AXI_BEAT_SHIFT];
      ag_beats_r  <= desc_beats;
    end else if (ar_issue) begin
      ag_addr_r  <= ag_addr_r + BEAT_ADDR_W'(burst_len);
      ag_beats_r <= ag_beats_r - DESC_BEATS_W'(burst_len);
      if (ag_beats_r == DESC_BEATS_W'(burst_len)) begin
        ag_active_r <= 1'b0;
      end
    end
  end

  // An address already offered is held until taken, even while draining
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r <= 1'b0;
      araddr_r  <= '0;
      arlen_r   <= '0;
    end else if (ar_issue) begin
      arvalid_r <= 1'b1;
      araddr_r  <= {ag_addr_r, AXI_BEAT_SHIFT'(0)};
      arlen_r   <= 8'(burst_len - BURST_LEN_W'(1));
    end else if (i_arready) begin
      arvalid_r <= 1'b0;
    end
  end

  assign o_arvalid = arvalid_r;
  assign o_arid    = FETCH_ARID;
  assign o_araddr  = araddr_r;
  assign o_arlen   = arlen_r;
  assign o_arsize  = AXI_SIZE_16B;
  assign o_arburst = AXI_BURST_INCR;
  assign o_arcache = FETCH_ARCACHE;
  assign o_arprot  = FETCH_ARPROT;

  // Outstanding bursts, oldest first; the count bounds reads in flight
  kd_fifo #(
    .WIDTH (BEAT_ADDR_W),
    .DEPTH (MAX_OUTSTANDING)
  ) u_burst_q (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_flush (1'b0),
    .i_valid (ar_issue),
    .o_ready (bf_ready),
    .i_data  (ag_addr_r),
    .o_valid (bf_valid),
    .i_ready (bf_pop),
    .o_data  (bf_addr),
    .o_count (bf_count),
    .o_free  (bf_free_unused)
  );

  // ===========================================================================
  // Read data into the pattern buffer
  // ===========================================================================
  logic                    rready_r;
  logic                    r_beat;
  logic                    r_bad;
  logic                    pb_wen;
  logic [BUFFER_AW-1:0]    pb_waddr_r;
  logic [BUFFER_AW-1:0]    pb_raddr_r;
  logic                    pb_ren;
  logic [AXI_DATA_W-1:0]   pb_rdata;
  logic [BUFFER_CNT_W-1:0] avail_r;
  logic [WORD_IDX_W+1:0]   r_idx_r;
  logic [AXI_ADDR_W-1:0]   beat_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r <= 1'b0;
    end else begin
      rready_r <= 1'b1;
    end
  end

  assign o_rready = rready_r;
  assign r_beat   = i_rvalid && rready_r && bf_valid;
  assign r_bad    = r_beat && (i_rresp != AXI_RESP_OKAY);
  assign bf_pop   = r_beat && i_rlast;
  assign pb_wen   = r_beat && !r_bad && run;

  // A burst never crosses 4 KB, so the beat index adds without carry out
  assign beat_addr = {bf_addr[BEAT_ADDR_W-1:PAGE_BEAT_W],
                      bf_addr[PAGE_BEAT_W-1:0] + PAGE_BEAT_W'(r_idx_r),
                      AXI_BEAT_SHIFT'(0)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_idx_r <= '0;
    end else if (r_beat) begin
      r_idx_r <= i_rlast ? '0 : r_idx_r + 1'b1;
    end
  end

  // Buffer pointers and credits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pb_waddr_r <= '0;
      pb_raddr_r <= '0;
      avail_r    <= '0;
      free_r     <= BUFFER_CNT_W'(BUFFER_DEPTH);
    end else if (!run) begin
      pb_waddr_r <= '0;
      pb_raddr_r <= '0;
      avail_r    <= '0;
      free_r     <= BUFFER_CNT_W'(BUFFER_DEPTH);
    end else begin
      if (pb_wen) begin
        pb_waddr_r <= pb_waddr_r + 1'b1;
      end
      if (pb_ren) begin
        pb_raddr_r <= pb_raddr_r + 1'b1;
      end
      avail_r <= avail_r + BUFFER_CNT_W'(pb_wen) - BUFFER_CNT_W'(pb_ren);
      free_r  <= free_r + BUFFER_CNT_W'(pb_ren)
               - (ar_issue ? BUFFER_CNT_W'(burst_len) : '0);
    end
  end

  kd_ram_1r1w #(
    .DEPTH (BUFFER_DEPTH),
    .WIDTH (AXI_DATA_W)
  ) u_pbuf (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_wen   (pb_wen),
    .i_waddr (pb_waddr_r),
    .i_wdata (i_rdata),
    .i_ren   (pb_ren),
    .i_raddr (pb_raddr_r),
    .o_rdata (pb_rdata)
  );

  // ===========================================================================
  // Unpacker
  // ===========================================================================
  logic  unp_busy;
  logic  pkt_open;
  logic  out_take;

  kd_pfetch_unpack u_unpack (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_run        (run),
    .i_pkt_valid  (uq_valid),
    .o_pkt_ready  (uq_pop),
    .i_pkt_offset (uq_data[UQ_W-1:PKT_LEN_W]),
    .i_pkt_length (uq_data[PKT_LEN_W-1:0]),
    .i_pbuf_avail (avail_r != '0),
    .o_pbuf_ren   (pb_ren),
    .i_pbuf_rdata (pb_rdata),
    .i_req_open   (req_take && (pq_req.length != '0)),
    .o_valid      (o_valid),
    .i_ready      (i_ready),
    .o_flit       (o_flit),
    .o_pkt_open   (pkt_open),
    .o_busy       (unp_busy)
  );

  assign out_take = o_valid && i_ready;

  // ===========================================================================
  // Error, lock and idle
  // ===========================================================================
  logic                     read_error_r;
  logic                     format_error_r;
  logic                     lock_abort_r;
  logic [AXI_ADDR_W-1:0]    err_addr_r;
  logic [1:0]               err_resp_r;
  logic                     irq_r;

  assign idle = (state_r != FETCH_DRAIN) && !dq_valid && !ag_active_r
             && !pq_valid && !uq_valid && !unp_busy && !pkt_open;
  assign rd_error   = run && r_bad;
  assign lock_abort = run && i_lock && !idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= FETCH_RUN;
    end else begin
      unique case (state_r)
        FETCH_RUN: begin
          if (rd_error || fmt_error || lock_abort) begin
            state_r <= FETCH_DRAIN;
          end
        end
        FETCH_DRAIN: begin
          if (!bf_valid && !pkt_open) begin
            state_r <= FETCH_HALT;
          end
        end
        FETCH_HALT: begin
          if (clear_error) begin
            state_r <= FETCH_RUN;
          end
        end
        default: state_r <= FETCH_HALT;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_error_r   <= 1'b0;
      format_error_r <= 1'b0;
      lock_abort_r   <= 1'b0;
      err_addr_r     <= '0;
      err_resp_r     <= AXI_RESP_OKAY;
      irq_r          <= 1'b0;
    end else begin
      irq_r <= rd_error || fmt_error;
      if (clear_error) begin
        read_error_r   <= 1'b0;
        format_error_r <= 1'b0;
        lock_abort_r   <= 1'b0;
        err_addr_r     <= '0;
        err_resp_r     <= AXI_RESP_OKAY;
      end else begin
        if (fmt_error) begin
          format_error_r <= 1'b1;
          err_addr_r     <= {i_desc.addr[AXI_ADDR_W-1:WORD_SHIFT], WORD_SHIFT'(0)};
        end
        if (rd_error) begin
          read_error_r <= 1'b1;
          err_addr_r   <= beat_addr;
          err_resp_r   <= i_rresp;
        end
        if (lock_abort) begin
          lock_abort_r <= 1'b1;
        end
      end
    end
  end

  assign o_idle      = idle;
  assign o_error     = read_error_r || format_error_r;
  assign o_irq_error = irq_r;

  // ===========================================================================
  // Counters
  // ===========================================================================
  logic [DATA_W-1:0] accepted_r;
  logic [DATA_W-1:0] completed_r;
  logic              clear_counts;
  logic              completed_inc;

  assign completed_inc = (run && req_take && (pq_req.length == '0))
                      || (out_take && o_flit.last && !o_flit.abort);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r  <= '0;
      completed_r <= '0;
    end else if (clear_counts) begin
      accepted_r  <= '0;
      completed_r <= '0;
    end else begin
      if (desc_push) begin
        accepted_r <= accepted_r + 1'b1;
      end
      if (completed_inc) begin
        completed_r <= completed_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // FETCH registers
  // ===========================================================================
  logic                    rsp_valid_r;
  reg_rsp_t                rsp_r;
  reg_rsp_t                rsp_nxt;
  logic [REG_OFFSET_W-1:0] offset;
  logic                    ctrl_write;
  logic [DATA_W-1:0]       status;
  logic [DATA_W-1:0]       level;
  logic [BUFFER_CNT_W-1:0] buffer_used;

  assign buffer_used = BUFFER_CNT_W'(BUFFER_DEPTH) - free_r;

  assign offset     = i_reg_req.addr[REG_OFFSET_W-1:0];
  assign ctrl_write = i_reg_valid && i_reg_req.write && (offset == FETCH_CTRL)
                   && !(i_reg_req.wdata[FCTRL_CLEAR_ERROR_BIT] && (state_r == FETCH_DRAIN));
  assign clear_error  = ctrl_write && i_reg_req.wdata[FCTRL_CLEAR_ERROR_BIT]
                     && (state_r == FETCH_HALT);
  assign clear_counts = ctrl_write && i_reg_req.wdata[FCTRL_CLEAR_COUNTS_BIT];

  always_comb begin
    status = '0;
    status[FST_READ_ERROR_BIT]   = read_error_r;
    status[FST_LOCK_ABORT_BIT]   = lock_abort_r;
    status[FST_DRAINING_BIT]     = (state_r == FETCH_DRAIN);
    status[FST_IDLE_BIT]         = idle;
    status[FST_RRESP_LSB +: 2]   = err_resp_r;
    status[FST_FORMAT_ERROR_BIT] = format_error_r;
    level = '0;
    level[FLVL_QUEUE_LSB +: DESC_CNT_W]          = dq_count;
    level[FLVL_OUTSTANDING_LSB +: OUTSTANDING_W] = OUTSTANDING_W'(bf_count);
    level[FLVL_BUFFER_LSB +: PBUF_CNT_W]         = PBUF_CNT_W'(buffer_used);
  end

  always_comb begin
    rsp_nxt = '0;
    if (i_reg_req.write) begin
      rsp_nxt.error = !ctrl_write;
    end else begin
      unique case (offset)
        FETCH_STATUS:      rsp_nxt.rdata = status;
        FETCH_ERR_ADDR_LO: rsp_nxt.rdata = err_addr_r[DATA_W-1:0];
        FETCH_ERR_ADDR_HI: rsp_nxt.rdata = DATA_W'(err_addr_r[AXI_ADDR_W-1:DATA_W]);
        FETCH_CTRL:        rsp_nxt.rdata = '0;
        FETCH_LEVEL:       rsp_nxt.rdata = level;
        FETCH_ACCEPTED:    rsp_nxt.rdata = accepted_r;
        FETCH_COMPLETED:   rsp_nxt.rdata = completed_r;
        default:           rsp_nxt.error = 1'b1;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      rsp_r       <= '0;
    end else begin
      rsp_valid_r <= i_reg_valid;
      if (i_reg_valid) begin
        rsp_r <= rsp_nxt;
      end
    end
  end

  assign o_reg_rsp_valid = rsp_valid_r;
  assign o_reg_rsp       = rsp_r;

  // ===========================================================================
  // Unused inputs
  // ===========================================================================
  // RID is not checked: the fetch issues every read with ID 0
  logic unused_rid;
  assign unused_rid = ^i_rid;

  // Each target answers every master alike and writes whole words
  logic unused_req;
  assign unused_req = ^{i_reg_req.master, i_reg_req.wstrb};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_ar_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_arvalid && !i_arready) |=> (o_arvalid && $stable(o_araddr) && $stable(o_arlen)));
  a_burst_page : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid |-> ({1'b0, o_araddr[PAGE_BEAT_W+AXI_BEAT_SHIFT-1:0]}
                   + ((13'(o_arlen) + 13'd1) << AXI_BEAT_SHIFT) <= 13'(AXI_PAGE_BYTES)));
  a_free_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_r <= BUFFER_CNT_W'(BUFFER_DEPTH));
  a_write_has_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pb_wen |-> ((BUFFER_CNT_W'(BUFFER_DEPTH) - free_r - avail_r) != '0));
  a_no_desc_outside_run : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != FETCH_RUN) |-> !o_desc_ready);
  a_rready_high : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    live_r |-> o_rready);

  // Bursts offered or in flight, and buffer credits, within their limits
  a_burst_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bf_count <= BURST_CNT_W'(MAX_OUTSTANDING));
  a_credit_sum : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ({1'b0, free_r} + {1'b0, avail_r}) <= (BUFFER_CNT_W + 1)'(BUFFER_DEPTH));
  a_issue_has_credit : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_issue |-> (free_r >= BUFFER_CNT_W'(burst_len)) && (burst_len != '0));

  // Beats still owed by the slave, offered bursts included, fit the credits
  // reserved for them, so a beat always finds a free entry
  localparam int unsigned OWED_W = BUFFER_CNT_W + BURST_CNT_W;

  logic [OWED_W-1:0]       owed_r;
  logic [OWED_W-1:0]       offered;
  logic [BUFFER_CNT_W-1:0] reserved;

  assign offered  = o_arvalid ? OWED_W'(o_arlen) + OWED_W'(1) : '0;
  assign reserved = BUFFER_CNT_W'(BUFFER_DEPTH) - free_r - avail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + ((o_arvalid && i_arready) ? offered : '0) - OWED_W'(r_beat);
    end
  end

  a_owed_within_credit : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run |-> ((owed_r + offered) <= OWED_W'(reserved)));

  // Pointers wrap at a power of two, a whole burst fits, and the FETCH_LEVEL
  // fields are as wide as the shipped sizes need
  a_sizes : assert property (@(posedge i_clk)
    (BUFFER_DEPTH == (1 << BUFFER_AW)) && (BUFFER_DEPTH >= AXI_MAX_BEATS)
    && (BUFFER_DEPTH <= PBUF_DEPTH) && (MAX_OUTSTANDING <= AXI_MAX_OUTSTANDING));
`endif

endmodule
