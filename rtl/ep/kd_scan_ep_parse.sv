// =============================================================================
// kd_scan_ep_parse.sv : endpoint packet parser
// =============================================================================

module kd_scan_ep_parse
  import kd_pkg::*;
  import kd_ep_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic [EP_ID_W-1:0]      i_ep_id,
  input  logic                    i_locked,
  input  logic                    i_backend_idle,
  input  logic                    i_running,

  // Input FIFO head
  input  logic                    i_valid,
  input  flit_t                   i_flit,
  output logic                    o_pop,

  // CONFIG registers
  input  logic [CHAIN_CNT_W-1:0]  i_chains,
  input  logic [SCAN_LEN_W-1:0]   i_length,
  input  ep_mode_e                i_mode,
  input  logic [CI_W-1:0]         i_ci,
  input  logic [W_W-1:0]          i_warm,
  output logic [SLICE_CNT_W-1:0]  o_slices,
  output logic                    o_cfg_index,
  output logic                    o_cfg_write,
  input  logic                    i_cfg_legal,
  input  logic                    i_resize,
  input  logic                    i_lb_stop,

  // Bit buffers, kind order S, E, M
  output logic [2:0]              o_push,
  output logic [DATA_W-1:0]       o_word,
  input  logic [2:0]              i_room,

  // Shift sequencer
  output logic                    o_shift_start,
  output logic [2:0]              o_kinds,
  output logic                    o_capture,
  output logic                    o_cap_start,
  output logic                    o_pkt_end,
  output logic                    o_pkt_ok,

  // Compactor chain mask of the current SHIFT
  output logic [MAX_CHAINS-1:0]   o_block,

  // Logs
  output logic                    o_fmt_err,
  output logic                    o_abort_err,
  output logic                    o_busy_err,
  output logic                    o_read_req,
  output logic                    o_hold_req,
  output logic [DATA_W-1:0]       o_read_tag
);

  typedef enum logic [2:0] {
    P_HDR      = 3'd0,
    P_MASK     = 3'd1,
    P_CFG_IDX  = 3'd2,
    P_CFG_DATA = 3'd3,
    P_SHIFT    = 3'd4,
    P_READ     = 3'd5,
    P_SKIP     = 3'd6
  } pstate_e;

  localparam int unsigned PROD_W   = CHAIN_CNT_W + SCAN_LEN_W;
  localparam int unsigned WPK_W    = PROD_W - 5;
  localparam int unsigned SETTLE_W = 2;
  localparam int unsigned TCI_W    = SLICE_CNT_W + CI_W;
  localparam int unsigned CSUM_W   = SLICE_CNT_W + SLICE_W_W;

  // Compressed lengths kept per slice width: S alone, one 8-bit field, S and
  // one field, two fields, all three
  typedef enum logic [2:0] {
    CW_S   = 3'd0,
    CW_F   = 3'd1,
    CW_SF  = 3'd2,
    CW_FF  = 3'd3,
    CW_SFF = 3'd4
  } cwidth_e;
  localparam int unsigned CWIDTHS = 5;

  pstate_e                 state_r;
  pstate_e                 state_nxt;
  pkt_type_e               hdr_type_r;
  logic                    hdr_capture_r;
  logic                    hdr_cmask_r;
  logic [PKT_LEN_W-1:0]    hdr_len_r;
  logic                    hdr_ok_r;
  logic                    hdr_ok;
  logic [PKT_LEN_W-1:0]    remain_r;
  logic [PKT_LEN_W-1:0]    remain_nxt;
  logic [1:0]              kind_r;
  logic [1:0]              kind_nxt;
  logic [2:0]              kinds_r;
  logic                    skip_addr_r;
  logic                    skip_addr_nxt;
  logic                    stop_wait_r;
  logic                    hold;
  logic                    valid;

  logic [PROD_W-1:0]       prod_r;
  logic [WPK_W-1:0]        wpk_r;
  logic [PKT_LEN_W-1:0]    len1_r;
  logic [PKT_LEN_W-1:0]    len2_r;
  logic [PKT_LEN_W-1:0]    len3_r;
  logic [SETTLE_W-1:0]     settle_r;

  logic [SLICE_CNT_W-1:0]  slices_r;
  logic [TCI_W-1:0]        slices_ci_r;
  logic [CWIDTHS-1:0][PKT_LEN_W-1:0] clen_r;
  logic [PKT_LEN_W-1:0]    comp_len;
  logic [1:0]              cmask_cnt_r;
  logic [1:0]              cmask_cnt_nxt;
  logic [MAX_CHAINS-1:0]   block_r;
  logic [2:0]              push_kinds;
  logic                    busy_type;

  logic                    ends;
  logic                    addressed;
  logic [2:0]              hdr_kinds;
  logic [PKT_LEN_W-1:0]    shift_len;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the CMASK flag is read
  pkt_hdr_t                in_hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_hdr    = pkt_hdr_t'(i_flit.data);
  assign ends      = i_flit.last || i_flit.abort;
  assign addressed = i_flit.data[i_ep_id];
  assign hdr_kinds = {in_hdr.kind_m, in_hdr.kind_e, in_hdr.kind_s};

  assign o_slices  = slices_r;
  assign o_block   = block_r;
  assign o_kinds   = kinds_r;
  assign o_capture = hdr_capture_r;
  assign o_word    = i_flit.data;

  // ===========================================================================
  // Expected SHIFT length
  // ===========================================================================
  // A two-stage product keeps the multiply off the header path; settle_r
  // holds headers back until it reflects the last CHAINS or LENGTH write,
  // and for the same three cycles after reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_r <= '0;
      wpk_r  <= '0;
      len1_r <= '0;
      len2_r <= '0;
      len3_r <= '0;
    end else begin
      prod_r <= PROD_W'(i_chains) * PROD_W'(i_length);
      wpk_r  <= WPK_W'((prod_r + PROD_W'(DATA_W - 1)) >> 5);
      len1_r <= PKT_LEN_W'(wpk_r);
      len2_r <= PKT_LEN_W'(wpk_r) << 1;
      len3_r <= PKT_LEN_W'(wpk_r) + (PKT_LEN_W'(wpk_r) << 1);
    end
  end

  always_comb begin
    case (kind_count(in_hdr.kind_s, in_hdr.kind_e, in_hdr.kind_m))
      2'd0:    shift_len = '0;
      2'd1:    shift_len = len1_r;
      2'd2:    shift_len = len2_r;
      default: shift_len = len3_r;
    endcase
  end

  // Compressed: W + L slices, then the word count for each slice width.
  // The three stages settle in the same three cycles as the product above.
  function automatic logic [PKT_LEN_W-1:0] ceil_words(input logic [CSUM_W-1:0] bits);
    return PKT_LEN_W'((bits + CSUM_W'(DATA_W - 1)) >> 5);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slices_r    <= SLICE_CNT_W'(1);
      slices_ci_r <= '0;
      clen_r      <= '0;
    end else begin
      slices_r         <= SLICE_CNT_W'(i_length) + SLICE_CNT_W'(i_warm);
      slices_ci_r      <= TCI_W'(slices_r) * TCI_W'(i_ci);
      clen_r[CW_S]     <= ceil_words(CSUM_W'(slices_ci_r));
      clen_r[CW_F]     <= ceil_words(CSUM_W'(slices_r) << 3);
      clen_r[CW_SF]    <= ceil_words(CSUM_W'(slices_ci_r) + (CSUM_W'(slices_r) << 3));
      clen_r[CW_FF]    <= ceil_words(CSUM_W'(slices_r) << 4);
      clen_r[CW_SFF]   <= ceil_words(CSUM_W'(slices_ci_r) + (CSUM_W'(slices_r) << 4));
    end
  end

  always_comb begin
    case ({in_hdr.kind_s, in_hdr.kind_e, in_hdr.kind_m})
      3'b100:  comp_len = clen_r[CW_S];
      3'b010:  comp_len = clen_r[CW_F];
      3'b001:  comp_len = clen_r[CW_F];
      3'b110:  comp_len = clen_r[CW_SF];
      3'b101:  comp_len = clen_r[CW_SF];
      3'b011:  comp_len = clen_r[CW_FF];
      3'b111:  comp_len = clen_r[CW_SFF];
      default: comp_len = '0;
    endcase
    if (in_hdr.flags[HDR_FLAG_CMASK]) begin
      comp_len = comp_len + PKT_LEN_W'(CMASK_WORDS);
    end
  end

  always_comb begin
    case (in_hdr.ptype)
      PKT_CONFIG:  hdr_ok = !in_hdr.length[0];
      PKT_SHIFT:   hdr_ok = (in_hdr.length == ((i_mode == EP_MODE_COMP) ? comp_len : shift_len));
      PKT_CAPTURE: hdr_ok = (in_hdr.length == '0);
      PKT_READ:    hdr_ok = (in_hdr.length == PKT_LEN_W'(1));
      default:     hdr_ok = 1'b0;
    endcase
  end

  // The CHAINS, LENGTH and CONFIG writes restart the settle count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '1;
    end else if (i_resize) begin
      settle_r <= '1;
    end else if (settle_r != '0) begin
      settle_r <= settle_r - 1'b1;
    end
  end

  // ===========================================================================
  // Next present kind
  // ===========================================================================
  // One return at the end of each function, because Verilator's branch
  // coverage does not count an if arm that ends in a return.
  function automatic logic [1:0] next_kind(input logic [1:0] cur, input logic [2:0] present);
    logic [1:0] cand;
    logic [1:0] kind;
    logic       found;
    cand  = cur;
    kind  = cur;
    found = 1'b0;
    for (int step = 0; step < 3; step++) begin
      cand = (cand == 2'd2) ? 2'd0 : cand + 2'd1;
      if (present[cand] && !found) begin
        kind  = cand;
        found = 1'b1;
      end
    end
    return kind;
  endfunction

  // The lower kind is tested last, so it takes priority. Two plain ifs keep
  // both tests as branch points, where an else-if chain gives line points.
  function automatic logic [1:0] first_kind(input logic [1:0] present);
    logic [1:0] kind;
    kind = 2'd2;
    if (present[1]) begin
      kind = 2'd1;
    end
    if (present[0]) begin
      kind = 2'd0;
    end
    return kind;
  endfunction

  // ===========================================================================
  // Packet state machine
  // ===========================================================================
  // A compressed SHIFT sends every slice word to the first bit buffer
  assign push_kinds = (i_mode == EP_MODE_COMP) ? 3'b001 : kinds_r;

  // After a stop pair the parser takes nothing until the segment has ended
  assign hold      = stop_wait_r && i_running;
  assign valid     = i_valid && !hold;
  assign busy_type = (hdr_type_r == PKT_SHIFT) || (hdr_type_r == PKT_CAPTURE);

  always_comb begin
    state_nxt     = state_r;
    remain_nxt    = remain_r;
    kind_nxt      = kind_r;
    cmask_cnt_nxt = cmask_cnt_r;
    skip_addr_nxt = skip_addr_r;
    o_pop         = 1'b0;
    o_push        = '0;
    o_shift_start = 1'b0;
    o_cap_start   = 1'b0;
    o_pkt_end     = 1'b0;
    o_pkt_ok      = 1'b0;
    o_fmt_err     = 1'b0;
    o_abort_err   = 1'b0;
    o_busy_err    = 1'b0;
    o_read_req    = 1'b0;
    o_hold_req    = 1'b0;
    o_cfg_index   = 1'b0;
    o_cfg_write   = 1'b0;

    case (state_r)
      // A running segment keeps the sequencer busy, and the packets it meets
      // are consumed without effect, so their headers are taken at once.
      P_HDR: begin
        if (valid && (i_running || (i_backend_idle && (settle_r == '0)))) begin
          o_pop = 1'b1;
          if (!ends) begin
            state_nxt = P_MASK;
          end
        end
      end

      P_MASK: begin
        if (valid) begin
          o_pop         = 1'b1;
          remain_nxt    = hdr_len_r;
          skip_addr_nxt = addressed;
          state_nxt     = ends ? P_HDR : P_SKIP;
          if (!addressed) begin
            // Consumed silently
          end else if (i_running && busy_type) begin
            o_busy_err  = 1'b1;
            o_abort_err = i_flit.abort;
          end else if (i_flit.abort) begin
            o_abort_err = 1'b1;
          end else if (!hdr_ok_r) begin
            o_fmt_err = 1'b1;
          end else begin
            case (hdr_type_r)
              PKT_CONFIG: begin
                if (i_flit.last) begin
                  o_fmt_err = (hdr_len_r != '0);
                end else if (hdr_len_r == '0) begin
                  o_fmt_err = 1'b1;
                end else begin
                  state_nxt = P_CFG_IDX;
                end
              end
              PKT_SHIFT: begin
                if (i_locked) begin
                  o_abort_err = 1'b1;
                end else begin
                  o_shift_start = 1'b1;
                  if (i_flit.last) begin
                    o_pkt_end = 1'b1;
                    o_pkt_ok  = (hdr_len_r == '0);
                    o_fmt_err = (hdr_len_r != '0);
                  end else if (hdr_len_r == '0) begin
                    o_pkt_end = 1'b1;
                    o_fmt_err = 1'b1;
                  end else begin
                    kind_nxt  = first_kind(push_kinds[1:0]);
                    state_nxt = P_SHIFT;
                    if ((i_mode == EP_MODE_COMP) && hdr_cmask_r) begin
                      cmask_cnt_nxt = 2'(CMASK_WORDS);
                    end
                  end
                end
              end
              PKT_CAPTURE: begin
                if (i_locked) begin
                  o_abort_err = 1'b1;
                end else if (i_flit.last) begin
                  o_cap_start = 1'b1;
                end else begin
                  o_fmt_err = 1'b1;
                end
              end
              default: begin
                if (i_flit.last) begin
                  o_fmt_err = 1'b1;
                end else begin
                  state_nxt = P_READ;
                end
              end
            endcase
          end
        end
      end

      P_CFG_IDX: begin
        if (valid) begin
          o_pop       = 1'b1;
          o_cfg_index = 1'b1;
          remain_nxt  = remain_r - 1'b1;
          if (i_flit.abort) begin
            o_abort_err = 1'b1;
            state_nxt   = P_HDR;
          end else if (i_flit.last) begin
            o_fmt_err = 1'b1;
            state_nxt = P_HDR;
          end else begin
            state_nxt = P_CFG_DATA;
          end
        end
      end

      P_CFG_DATA: begin
        if (valid) begin
          o_pop      = 1'b1;
          remain_nxt = remain_r - 1'b1;
          if (i_flit.abort) begin
            o_abort_err = 1'b1;
            state_nxt   = P_HDR;
          end else begin
            o_cfg_write = 1'b1;
            o_fmt_err   = !i_cfg_legal;
            if (remain_r == PKT_LEN_W'(1)) begin
              if (i_flit.last) begin
                state_nxt = P_HDR;
              end else begin
                o_fmt_err = 1'b1;
                state_nxt = P_SKIP;
              end
            end else if (i_flit.last) begin
              o_fmt_err = 1'b1;
              state_nxt = P_HDR;
            end else begin
              state_nxt = P_CFG_IDX;
            end
          end
        end
      end

      P_SHIFT: begin
        if (i_locked) begin
          // The sequencer reports the lock abort
          o_pkt_end = 1'b1;
          state_nxt = P_SKIP;
        end else if (i_valid && i_flit.abort) begin
          o_pop       = 1'b1;
          o_pkt_end   = 1'b1;
          o_abort_err = 1'b1;
          state_nxt   = P_HDR;
        end else if (i_valid && ((cmask_cnt_r != '0) || i_room[kind_r])) begin
          o_pop      = 1'b1;
          remain_nxt = remain_r - 1'b1;
          if (cmask_cnt_r != '0) begin
            cmask_cnt_nxt = cmask_cnt_r - 1'b1;
          end else begin
            o_push[kind_r] = 1'b1;
            kind_nxt       = next_kind(kind_r, push_kinds);
          end
          if (i_flit.last) begin
            o_pkt_end = 1'b1;
            o_pkt_ok  = (remain_r == PKT_LEN_W'(1));
            o_fmt_err = (remain_r != PKT_LEN_W'(1));
            state_nxt = P_HDR;
          end else if (remain_r == PKT_LEN_W'(1)) begin
            o_pkt_end = 1'b1;
            o_fmt_err = 1'b1;
            state_nxt = P_SKIP;
          end
        end
      end

      P_READ: begin
        if (valid) begin
          o_pop     = 1'b1;
          state_nxt = ends ? P_HDR : P_SKIP;
          if (i_flit.abort) begin
            o_abort_err = 1'b1;
          end else if (i_flit.last) begin
            o_read_req = !i_running;
            o_hold_req = i_running;
          end else begin
            o_fmt_err = 1'b1;
          end
        end
      end

      default: begin
        if (valid) begin
          o_pop       = 1'b1;
          o_abort_err = i_flit.abort && skip_addr_r;
          if (ends) begin
            state_nxt = P_HDR;
          end
        end
      end
    endcase

    if (state_nxt != P_SHIFT) begin
      cmask_cnt_nxt = '0;
    end
  end

  assign o_read_tag = i_flit.data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= P_HDR;
      hdr_type_r    <= PKT_CONFIG;
      hdr_capture_r <= 1'b0;
      hdr_cmask_r   <= 1'b0;
      hdr_len_r     <= '0;
      hdr_ok_r     <= 1'b0;
      remain_r     <= '0;
      cmask_cnt_r  <= '0;
      kind_r       <= '0;
      kinds_r      <= '0;
      skip_addr_r  <= 1'b0;
      stop_wait_r  <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      remain_r    <= remain_nxt;
      cmask_cnt_r <= cmask_cnt_nxt;
      kind_r      <= kind_nxt;
      skip_addr_r <= skip_addr_nxt;
      if (i_lb_stop) begin
        stop_wait_r <= 1'b1;
      end else if (!i_running) begin
        stop_wait_r <= 1'b0;
      end
      if (state_r == P_HDR && o_pop) begin
        hdr_type_r    <= in_hdr.ptype;
        hdr_capture_r <= in_hdr.capture;
        hdr_cmask_r   <= in_hdr.flags[HDR_FLAG_CMASK];
        hdr_len_r     <= in_hdr.length;
        hdr_ok_r <= hdr_ok;
        kinds_r  <= hdr_kinds;
      end
    end
  end

  // ===========================================================================
  // Chain mask
  // ===========================================================================
  // Cleared by every SHIFT and read only by its own compares
  always_ff @(posedge i_clk) begin
    if (o_shift_start) begin
      block_r <= '0;
    end else if (state_r == P_SHIFT && o_pop && (cmask_cnt_r != '0)) begin
      if (cmask_cnt_r == 2'(CMASK_WORDS)) begin
        block_r[DATA_W-1:0] <= i_flit.data;
      end else begin
        block_r[MAX_CHAINS-1:DATA_W] <= i_flit.data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pop_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pop |-> i_valid);
  a_push_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_push & ~i_room) == '0));
  a_one_start : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_shift_start && o_cap_start));
  a_settled_len : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == P_HDR && o_pop && !ends && in_hdr.ptype == PKT_SHIFT && settle_r == '0)
    |-> (len1_r == PKT_LEN_W'((32'(i_chains) * 32'(i_length) + 32'd31) >> 5)));
  a_settled_comp_len : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == P_HDR && o_pop && !ends && in_hdr.ptype == PKT_SHIFT && settle_r == '0)
    |-> (clen_r[CW_SFF] ==
         PKT_LEN_W'(((32'(i_length) + 32'(i_warm)) * (32'(i_ci) + 32'd16) + 32'd31) >> 5)));
  a_cmask_in_shift : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cmask_cnt_r != '0) |-> (state_r == P_SHIFT));
  a_busy_full_rate : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_running && !hold && i_valid) |-> o_pop);
  a_no_start_in_segment : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_running |-> !(o_shift_start || o_cap_start || o_read_req));
  a_hold_only_in_segment : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hold_req |-> i_running);
`endif

endmodule
