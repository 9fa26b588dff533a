// =============================================================================
// kd_proc_io.sv : test processor register-bus and network transfer states
// =============================================================================

module kd_proc_io
  import kd_pkg::*;
  import kd_proc_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_lock,

  // Sequencer
  input  core_state_e            i_state,
  input  logic                   i_exec,
  input  logic                   i_send_start,
  input  logic                   i_abort_pend,
  input  logic [DATA_W-1:0]      i_cnt,
  output core_state_e            o_state_nxt,
  output logic                   o_error,
  output logic                   o_set_flag,
  output logic                   o_cnt_dec,
  output logic                   o_flush,

  // Decoded instruction and operands
  input  opcode_e                i_op,
  input  logic [INSN_IMM_W-1:0]  i_imm16,
  input  logic [DATA_W-1:0]      i_opa,
  input  logic [DATA_W-1:0]      i_opb,
  input  logic [DATA_W-1:0]      i_opc,
  output logic                   o_load,
  output logic [DATA_W-1:0]      o_load_data,

  // Program word stream
  input  logic                   i_st_busy,
  input  logic                   i_chunk_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  // Payload chunks carry no expected or mask words
  input  chunk_t                 i_chunk,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                   o_chunk_ready,

  // Register-bus master
  output logic                   o_bus_valid,
  output reg_req_t               o_bus_req,
  input  logic                   i_bus_grant,
  input  logic                   i_bus_rsp_valid,
  input  reg_rsp_t               i_bus_rsp,

  // Network
  output logic                   o_desc_valid,
  input  logic                   i_desc_ready,
  output fetch_desc_t            o_desc,
  output logic                   o_inl_req_valid,
  input  logic                   i_inl_req_ready,
  output pkt_req_t               o_inl_req,
  output logic                   o_inl_valid,
  input  logic                   i_inl_ready,
  output logic [DATA_W-1:0]      o_inl_data,
  output logic                   o_inl_last,
  output logic [SYNC_TAG_W-1:0]  o_sync_tag,
  output logic                   o_sync_tag_load,
  input  logic [NUM_EPS-1:0]     i_ans_match,
  input  logic [NUM_EPS-1:0]     i_ans_fail
);

  logic                  bus_valid_r;
  logic                  bus_valid_nxt;
  reg_req_t              bus_req_r;
  reg_req_t              bus_req_nxt;
  logic [DATA_W-1:0]     poll_cnt_r;

  logic                  desc_valid_r;
  logic                  desc_valid_nxt;
  fetch_desc_t           desc_r;
  fetch_desc_t           desc_nxt;
  logic                  req_valid_r;
  logic                  req_valid_nxt;
  pkt_req_t              req_r;
  pkt_req_t              req_nxt;
  logic                  ndata_valid_r;
  logic                  ndata_valid_nxt;
  logic [NUM_EPS-1:0]    nmask_r;
  logic [SYNC_TAG_W-1:0] tag_r;
  logic                  tag_load_r;
  logic                  tag_load_nxt;

  // ---------------------------------------------------------------------------
  // Transfer states
  // ---------------------------------------------------------------------------
  always_comb begin
    o_state_nxt     = i_state;
    o_error         = 1'b0;
    o_set_flag      = 1'b0;
    o_cnt_dec       = 1'b0;
    o_flush         = 1'b0;
    o_load          = 1'b0;
    o_load_data     = i_bus_rsp.rdata;
    bus_valid_nxt   = bus_valid_r;
    bus_req_nxt     = bus_req_r;
    desc_valid_nxt  = desc_valid_r;
    desc_nxt        = desc_r;
    req_valid_nxt   = req_valid_r;
    req_nxt         = req_r;
    ndata_valid_nxt = ndata_valid_r;
    tag_load_nxt    = 1'b0;

    o_chunk_ready   = 1'b0;
    o_inl_valid     = ndata_valid_r;
    o_inl_data      = DATA_W'(tag_r);
    o_inl_last      = 1'b1;

    // Starts from the execute stage and the SEND stream check
    if (i_exec) begin
      case (i_op)
        OP_RWR, OP_RRD, OP_RWAIT: begin
          bus_valid_nxt       = 1'b1;
          bus_req_nxt.master  = MASTER_PROC;
          bus_req_nxt.write   = (i_op == OP_RWR);
          bus_req_nxt.addr    = i_imm16;
          bus_req_nxt.wdata   = i_opb;
          bus_req_nxt.wstrb   = '1;
        end
        OP_ENQ: begin
          desc_valid_nxt      = 1'b1;
          desc_nxt.addr       = {i_opb[AXI_ADDR_W-DATA_W-1:0], i_opa};
          desc_nxt.length     = i_opc[PKT_LEN_W-1:0];
          desc_nxt.spec       = pkt_spec_t'(i_imm16);
        end
        OP_NSYNC: begin
          tag_load_nxt = 1'b1;
        end
        default: begin
        end
      endcase
    end
    if (i_send_start) begin
      req_valid_nxt    = 1'b1;
      req_nxt.spec     = pkt_spec_t'(i_imm16);
      req_nxt.length   = i_opa[PKT_LEN_W-1:0];
      req_nxt.mask     = i_opb;
    end

    case (i_state)
      CS_BUS_REQ: begin
        if (i_bus_grant) begin
          bus_valid_nxt = 1'b0;
          o_state_nxt   = CS_BUS_RSP;
        end
      end

      CS_BUS_RSP: begin
        if (i_bus_rsp_valid) begin
          o_state_nxt = CS_FETCH;
          if (i_abort_pend) begin
            o_state_nxt = CS_IDLE;
          end else if (i_bus_rsp.error) begin
            o_state_nxt = CS_IDLE;
            o_error     = 1'b1;
          end else if (i_op == OP_RRD) begin
            o_load = 1'b1;
          end else if ((i_op == OP_RWAIT) && ((i_bus_rsp.rdata & i_opb) != i_opa)) begin
            if (poll_cnt_r > i_opc) begin
              o_set_flag = 1'b1;
            end else begin
              o_state_nxt   = CS_BUS_REQ;
              bus_valid_nxt = 1'b1;
            end
          end
        end
      end

      CS_ENQ: begin
        if (i_desc_ready || i_abort_pend) begin
          desc_valid_nxt = 1'b0;
          o_state_nxt    = i_abort_pend ? CS_IDLE : CS_FETCH;
        end
      end

      CS_SEND_REQ: begin
        if (i_inl_req_ready) begin
          req_valid_nxt = 1'b0;
          o_state_nxt   = (i_cnt == '0) ? CS_DRAIN : CS_SEND_DATA;
        end
        if (i_lock) begin
          req_valid_nxt = 1'b0;
          o_state_nxt   = CS_DRAIN;
        end
      end

      CS_SEND_DATA: begin
        o_inl_valid   = i_chunk_valid;
        o_inl_data    = i_chunk.stim;
        o_inl_last    = i_chunk.last;
        o_chunk_ready = i_inl_ready;
        if (i_lock) begin
          o_state_nxt = CS_DRAIN;
        end else if (i_chunk_valid && i_inl_ready && i_chunk.last) begin
          o_state_nxt = CS_DRAIN;
        end
      end

      CS_NSYNC_TAG: begin
        req_valid_nxt          = !i_lock;
        req_nxt                = '0;
        req_nxt.spec.dest_mode = DEST_MASK;
        req_nxt.spec.ptype_sel = PSEL_READ;
        req_nxt.length         = PKT_LEN_W'(1);
        req_nxt.mask           = i_opa;
        o_state_nxt            = i_lock ? CS_DRAIN : CS_NSYNC_REQ;
      end

      CS_NSYNC_REQ: begin
        if (i_inl_req_ready) begin
          req_valid_nxt   = 1'b0;
          ndata_valid_nxt = 1'b1;
          o_state_nxt     = CS_NSYNC_DATA;
        end
        if (i_lock) begin
          req_valid_nxt   = 1'b0;
          ndata_valid_nxt = 1'b0;
          o_state_nxt     = CS_DRAIN;
        end
      end

      CS_NSYNC_DATA: begin
        if (i_inl_ready || i_lock) begin
          ndata_valid_nxt = 1'b0;
          o_state_nxt     = (i_abort_pend || i_lock) ? CS_DRAIN : CS_NSYNC_WAIT;
        end
      end

      CS_NSYNC_WAIT: begin
        o_cnt_dec = 1'b1;
        if (i_abort_pend) begin
          o_state_nxt = CS_IDLE;
        end else if ((i_ans_match & nmask_r) == nmask_r) begin
          o_set_flag  = |(i_ans_fail & nmask_r);
          o_state_nxt = CS_FETCH;
        end else if (i_cnt == '0) begin
          o_set_flag  = 1'b1;
          o_state_nxt = CS_FETCH;
        end
      end

      // Common end of SEND and NSYNC, and of any lock withdrawal
      CS_DRAIN: begin
        o_flush = i_abort_pend || i_lock;
        if (!i_st_busy && !i_chunk_valid) begin
          o_state_nxt = i_abort_pend ? CS_IDLE : CS_FETCH;
        end else if (o_flush) begin
          o_state_nxt = CS_IDLE;
        end
      end

      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bus_valid_r   <= 1'b0;
      bus_req_r     <= '0;
      poll_cnt_r    <= '0;
      desc_valid_r  <= 1'b0;
      desc_r        <= '0;
      req_valid_r   <= 1'b0;
      req_r         <= '0;
      ndata_valid_r <= 1'b0;
      nmask_r       <= '0;
      tag_r         <= '0;
      tag_load_r    <= 1'b0;
    end else begin
      bus_valid_r   <= bus_valid_nxt;
      bus_req_r     <= bus_req_nxt;
      desc_valid_r  <= desc_valid_nxt;
      desc_r        <= desc_nxt;
      req_valid_r   <= req_valid_nxt;
      req_r         <= req_nxt;
      ndata_valid_r <= ndata_valid_nxt;
      tag_load_r    <= tag_load_nxt;

      if (tag_load_nxt) begin
        tag_r   <= tag_r + SYNC_TAG_W'(1);
        nmask_r <= i_opa;
      end

      // RWAIT counts from its execute cycle
      if (i_state == CS_EXEC) begin
        poll_cnt_r <= DATA_W'(1);
      end else if (poll_cnt_r != '1) begin
        poll_cnt_r <= poll_cnt_r + DATA_W'(1);
      end
    end
  end

  assign o_bus_valid     = bus_valid_r;
  assign o_bus_req       = bus_req_r;
  assign o_desc_valid    = desc_valid_r;
  assign o_desc          = desc_r;
  assign o_inl_req_valid = req_valid_r;
  assign o_inl_req       = req_r;
  assign o_sync_tag      = tag_r;
  assign o_sync_tag_load = tag_load_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_bus_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_bus_valid && !i_bus_grant) |=> (o_bus_valid && $stable(o_bus_req)));
  a_desc_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_desc_valid && !i_desc_ready && !i_abort_pend) |=> (o_desc_valid && $stable(o_desc)));
  a_req_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_inl_req_valid && !i_inl_req_ready && !i_lock) |=> (o_inl_req_valid && $stable(o_inl_req)));
  a_inl_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_inl_valid && !i_inl_ready && !i_lock) |=>
      (o_inl_valid && $stable(o_inl_data) && $stable(o_inl_last)));
`endif

endmodule
