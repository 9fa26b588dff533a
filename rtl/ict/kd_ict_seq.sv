// =============================================================================
// kd_ict_seq.sv : A2 run sequencer, first set and lane RAMs
// =============================================================================

module kd_ict_seq
  import kd_pkg::*;
  import kd_ict_pkg::*;
(
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,
  input  logic                                         i_lock,

  // Control from the register block
  input  ict_cfg_t                                     i_cfg,
  input  logic                                         i_start,
  input  logic                                         i_abort,
  input  logic                                         i_sched_run,
  output ict_result_t                                  o_result,

  // Lane window, data two cycles after the request
  input  logic                                         i_lane_rd,
  input  logic [D2D_LANE_W-1:0]                        i_lane_rd_lane,
  output logic [ICT_CODE_W-1:0]                        o_lane_rd_code,
  output logic [ICT_CODE_W-1:0]                        o_lane_rd_resp,

  // Result window, data one cycle after the index
  input  logic [ICT_ENTRY_W-1:0]                       i_res_rd_idx,
  output logic                                         o_res_rd_valid,
  output ict_entry_t                                   o_res_rd_entry,

  // Lanes
  output logic [D2D_LANES-1:0]                         o_d2d_tx,
  output logic                                         o_d2d_test_en,
  input  logic [D2D_LANES-1:0]                         i_d2d_rx,
  output logic [D2D_SPARE_LANES-1:0]                   o_d2d_remap_valid,
  output logic [D2D_SPARE_LANES-1:0][D2D_LANE_W-1:0]   o_d2d_remap_lane,

  // BIST status
  output logic                                         o_done,
  output logic                                         o_fail,
  output logic                                         o_irq_done,
  output logic                                         o_run_end
);

  typedef enum logic [3:0] {
    S_IDLE,
    S_PCALC,
    S_LOAD,
    S_GEN,
    S_FS_SWEEP,
    S_FS_WAIT,
    S_CMP,
    S_PASS_GO,
    S_PASS_WAIT,
    S_SS_WAIT,
    S_FAIL_SET,
    S_DONE_SET
  } state_e;

  typedef logic [ICT_BEAT_LANES-1:0][ICT_CODE_W-1:0] word_t;

  // ===========================================================================
  // State
  // ===========================================================================
  state_e                  state_r;
  ict_pass_e               pass_r;
  logic                    active_r;
  logic                    done_r;
  logic                    fail_r;
  logic                    irq_r;
  logic                    run_end_r;
  logic                    too_many_r;
  logic                    aborted_r;
  logic [ICT_P_W-1:0]      p_r;
  logic [ICT_CODE_W-1:0]   pmask_r;
  logic [ICT_VEC_W-1:0]    vectors_r;
  logic [ICT_VEC_W-1:0]    vec_r;
  logic [ICT_P_W-1:0]      bidx_r;
  logic [D2D_LANE_W-1:0]   lane_r;
  logic [ICT_WORD_AW-1:0]  word_r;
  logic                    issue_r;
  logic [ICT_SETTLE_W-1:0] settle_r;
  word_t                   acc_r;

  logic                    inv;
  logic                    abort_now;
  logic [D2D_LANE_W-1:0]   total;
  logic [ICT_P_W-1:0]      p_calc;

  // The open value only marks stuck opens, in the register block
  logic unused_open;
  assign unused_open = i_cfg.open_value;

  assign inv       = (i_cfg.dom == DOM_WIRED_AND);
  assign abort_now = (state_r != S_IDLE) && (i_lock || i_abort);
  assign total     = D2D_LANE_W'(i_cfg.n) + D2D_LANE_W'(i_cfg.s);

  function automatic logic tested(input logic [D2D_LANE_W-1:0] lane,
                                  input logic [ICT_N_W-1:0]    n,
                                  input logic [ICT_S_W-1:0]    s);
    if (lane < D2D_LANE_W'(D2D_FUNC_LANES)) begin
      return lane < D2D_LANE_W'(n);
    end
    return (lane - D2D_LANE_W'(D2D_FUNC_LANES)) < D2D_LANE_W'(s);
  endfunction

  // Smallest p of at least 2 whose binomial covers T; constant compares only
  always_comb begin
    p_calc = ICT_P_W'(ICT_P_MAX);
    for (int p = ICT_P_MAX; p >= ICT_P_MIN; p--) begin
      if (ICT_BINOM[p] >= 32'(total)) begin
        p_calc = ICT_P_W'(p);
      end
    end
  end

  // ===========================================================================
  // Code generator and RAMs
  // ===========================================================================
  logic [ICT_CODE_W-1:0]   gen_code;
  logic                    gen_load;
  logic                    gen_advance;

  kd_ict_codegen u_codegen (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_load    (gen_load),
    .i_p       (p_r),
    .i_advance (gen_advance),
    .o_code    (gen_code)
  );

  logic                    code_wen;
  logic [ICT_WORD_AW-1:0]  code_waddr;
  word_t                   code_wdata;
  logic                    ram_ren;
  logic [ICT_WORD_AW-1:0]  ram_raddr;
  word_t                   code_rdata;
  logic                    resp_wen;
  logic [ICT_WORD_AW-1:0]  resp_waddr;
  word_t                   resp_wdata;
  word_t                   resp_rdata;

  kd_ram_1r1w #(
    .DEPTH (ICT_WORDS),
    .WIDTH (ICT_WORD_W)
  ) u_code_ram (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_wen   (code_wen),
    .i_waddr (code_waddr),
    .i_wdata (code_wdata),
    .i_ren   (ram_ren),
    .i_raddr (ram_raddr),
    .o_rdata (code_rdata)
  );

  kd_ram_1r1w #(
    .DEPTH (ICT_WORDS),
    .WIDTH (ICT_WORD_W)
  ) u_resp_ram (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_wen   (resp_wen),
    .i_waddr (resp_waddr),
    .i_wdata (resp_wdata),
    .i_ren   (ram_ren),
    .i_raddr (ram_raddr),
    .o_rdata (resp_rdata)
  );

  // ===========================================================================
  // Lanes and table
  // ===========================================================================
  logic                        ln_zero;
  logic                        ln_clear;
  logic                        ln_shift;
  logic [ICT_BEAT_LANES-1:0]   ln_slice;
  logic                        ln_capture;
  logic                        ln_cap_shift;
  logic [ICT_BEAT_LANES-1:0]   cap_slice;
  logic                        tb_set_valid;
  logic [D2D_LANE_W-1:0]       tb_set_lane;
  logic [D2D_LANE_W-1:0]       tb_pick_lane;
  logic                        pick_bit;

  kd_ict_lanes u_lanes (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_lock        (i_lock),
    .i_active      (active_r && !abort_now),
    .i_inv         (inv),
    .i_zero        (ln_zero),
    .i_clear       (ln_clear),
    .i_shift_valid (ln_shift),
    .i_shift_slice (ln_slice),
    .i_set_valid   (tb_set_valid),
    .i_set_lane    (tb_set_lane),
    .i_capture     (ln_capture),
    .i_cap_shift   (ln_cap_shift),
    .o_cap_slice   (cap_slice),
    .i_pick_lane   (tb_pick_lane),
    .o_pick_bit    (pick_bit),
    .o_d2d_tx      (o_d2d_tx),
    .o_d2d_test_en (o_d2d_test_en),
    .i_d2d_rx      (i_d2d_rx)
  );

  logic                        tb_clear;
  logic                        add_valid;
  logic [D2D_LANE_W-1:0]       add_lane;
  logic [ICT_CODE_W-1:0]       add_resp;
  logic                        add_seen0;
  logic                        add_seen1;
  logic [ICT_CNT_W-1:0]        tb_count;
  logic                        cmd_valid;
  logic                        cmd_ready;
  logic                        cmd_done;
  logic                        sweep_drive;
  logic                        sweep_store;
  logic [ICT_CNT_W-1:0]        tb_groups;
  logic [ICT_CNT_W-1:0]        tb_kmax;
  logic [ICT_CNT_W-1:0]        tb_shorts;
  logic [ICT_CNT_W-1:0]        tb_opens;
  logic [ICT_CNT_W-1:0]        tb_uncl;
  logic                        tb_unrep;
  logic [ICT_VEC_W-1:0]        second_total;

  kd_ict_table u_table (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_clear        (tb_clear),
    .i_inv          (inv),
    .i_s            (i_cfg.s),
    .i_add_valid    (add_valid),
    .i_add_lane     (add_lane),
    .i_add_resp     (add_resp),
    .i_add_seen0    (add_seen0),
    .i_add_seen1    (add_seen1),
    .o_count        (tb_count),
    .i_cmd_valid    (cmd_valid),
    .i_cmd          (pass_r),
    .i_drive        (sweep_drive),
    .i_store        (sweep_store),
    .i_vec          (vec_r),
    .o_cmd_ready    (cmd_ready),
    .o_cmd_done     (cmd_done),
    .o_set_valid    (tb_set_valid),
    .o_set_lane     (tb_set_lane),
    .o_pick_lane    (tb_pick_lane),
    .i_pick_bit     (pick_bit),
    .o_groups       (tb_groups),
    .o_kmax         (tb_kmax),
    .o_shorts       (tb_shorts),
    .o_opens        (tb_opens),
    .o_uncl         (tb_uncl),
    .o_unrepairable (tb_unrep),
    .o_remap_valid  (o_d2d_remap_valid),
    .o_remap_lane   (o_d2d_remap_lane),
    .i_rd_idx       (i_res_rd_idx),
    .o_rd_valid     (o_res_rd_valid),
    .o_rd_entry     (o_res_rd_entry)
  );

  assign second_total = ICT_VEC_W'(tb_groups) + ICT_VEC_W'(tb_kmax);
  assign sweep_drive  = (vec_r < second_total);
  assign sweep_store  = (vec_r != '0);

  // ===========================================================================
  // Sweep stage 1: RAM data of the word issued last cycle
  // ===========================================================================
  logic                    s1_v_r;
  logic [ICT_WORD_AW-1:0]  s1_word_r;
  logic                    s1_last_r;
  logic                    cmp_b_v_r;
  logic [D2D_LANE_W-1:0]   cmp_b_lane_r;
  logic                    cmp_c_v_r;
  logic                    cmp_c_faulty_r;
  logic                    cmp_c_last_r;
  logic [D2D_LANE_W-1:0]   cmp_c_lane_r;
  logic [ICT_CODE_W-1:0]   cmp_c_resp_r;
  logic [ICT_CODE_W-1:0]   cmp_b_code;
  logic [ICT_CODE_W-1:0]   cmp_b_resp;
  logic                    fs_drive;
  logic                    fs_store;

  assign fs_drive   = (vec_r < ICT_VEC_W'(p_r));
  assign fs_store   = (vec_r != '0);
  assign cmp_b_code = code_rdata[cmp_b_lane_r[ICT_BEAT_W-1:0]];
  assign cmp_b_resp = resp_rdata[cmp_b_lane_r[ICT_BEAT_W-1:0]];

  always_comb begin
    ln_slice = '0;
    for (int i = 0; i < ICT_BEAT_LANES; i++) begin
      ln_slice[i] = code_rdata[i][bidx_r];
    end
  end

  // A vector's bit enters at bit 0, so vector 1 ends as the top bit of p
  always_comb begin
    resp_wdata = '0;
    for (int i = 0; i < ICT_BEAT_LANES; i++) begin
      if (vec_r == ICT_VEC_W'(1)) begin
        resp_wdata[i] = ICT_CODE_W'(cap_slice[i]);
      end else begin
        resp_wdata[i] = {resp_rdata[i][ICT_CODE_W-2:0], cap_slice[i]};
      end
    end
  end

  // ===========================================================================
  // Combinational control
  // ===========================================================================
  logic [ICT_BEAT_W-1:0]   gen_slot;
  logic                    gen_tested;

  assign gen_slot   = lane_r[ICT_BEAT_W-1:0];
  assign gen_tested = tested(lane_r, i_cfg.n, i_cfg.s);

  always_comb begin
    gen_load     = 1'b0;
    gen_advance  = 1'b0;
    code_wen     = 1'b0;
    code_waddr   = lane_r[D2D_LANE_W-1:ICT_BEAT_W];
    code_wdata   = acc_r;
    ram_ren      = 1'b0;
    ram_raddr    = word_r;
    resp_wen     = 1'b0;
    resp_waddr   = s1_word_r;
    ln_zero      = 1'b0;
    ln_clear     = 1'b0;
    ln_shift     = 1'b0;
    ln_capture   = 1'b0;
    ln_cap_shift = 1'b0;
    tb_clear     = 1'b0;
    cmd_valid    = 1'b0;
    add_valid    = cmp_c_v_r && cmp_c_faulty_r && (tb_count < ICT_CNT_W'(ICT_GROUP_LANES));
    add_lane     = cmp_c_lane_r;
    add_resp     = cmp_c_resp_r;
    add_seen1    = (cmp_c_resp_r != '0);
    add_seen0    = (cmp_c_resp_r != pmask_r);

    code_wdata[gen_slot] = gen_tested ? gen_code : '0;

    unique case (state_r)
      S_IDLE: begin
        ram_ren   = i_lane_rd;
        ram_raddr = i_lane_rd_lane[D2D_LANE_W-1:ICT_BEAT_W];
        tb_clear  = i_start;
      end
      // Drive turns non-dominant in the cycle test enable rises
      S_PCALC: begin
        ln_clear = 1'b1;
      end
      S_LOAD: begin
        gen_load = 1'b1;
      end
      S_GEN: begin
        gen_advance = gen_tested;
        code_wen    = (gen_slot == ICT_BEAT_W'(ICT_BEAT_LANES - 1));
      end
      S_FS_SWEEP: begin
        ram_ren      = issue_r;
        ln_shift     = s1_v_r && fs_drive;
        ln_cap_shift = s1_v_r && fs_store;
        resp_wen     = s1_v_r && fs_store;
      end
      S_FS_WAIT, S_SS_WAIT: begin
        ln_capture = (settle_r == ICT_SETTLE_W'(1));
      end
      S_CMP: begin
        ram_ren   = issue_r && (lane_r[ICT_BEAT_W-1:0] == '0);
        ram_raddr = lane_r[D2D_LANE_W-1:ICT_BEAT_W];
      end
      S_PASS_GO: begin
        cmd_valid = cmd_ready;
        ln_clear  = cmd_ready && (pass_r == PASS_SWEEP) && sweep_drive;
      end
      S_DONE_SET: begin
        ln_zero = 1'b1;
      end
      default: ;
    endcase

    if (abort_now) begin
      ln_zero   = 1'b1;
      ln_clear  = 1'b0;
      tb_clear  = 1'b1;
      add_valid = 1'b0;
      cmd_valid = 1'b0;
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= S_IDLE;
      pass_r         <= PASS_GROUP;
      active_r       <= 1'b0;
      done_r         <= 1'b0;
      fail_r         <= 1'b0;
      irq_r          <= 1'b0;
      run_end_r      <= 1'b0;
      too_many_r     <= 1'b0;
      aborted_r      <= 1'b0;
      p_r            <= '0;
      pmask_r        <= '0;
      vectors_r      <= '0;
      vec_r          <= '0;
      bidx_r         <= '0;
      lane_r         <= '0;
      word_r         <= '0;
      issue_r        <= 1'b0;
      settle_r       <= '0;
      acc_r          <= '0;
      s1_v_r         <= 1'b0;
      s1_word_r      <= '0;
      s1_last_r      <= 1'b0;
      cmp_b_v_r      <= 1'b0;
      cmp_b_lane_r   <= '0;
      cmp_c_v_r      <= 1'b0;
      cmp_c_faulty_r <= 1'b0;
      cmp_c_last_r   <= 1'b0;
      cmp_c_lane_r   <= '0;
      cmp_c_resp_r   <= '0;
    end else begin
      irq_r     <= 1'b0;
      run_end_r <= abort_now || (state_r == S_DONE_SET);
      s1_v_r    <= 1'b0;
      s1_last_r <= 1'b0;
      cmp_b_v_r <= 1'b0;
      cmp_c_v_r <= 1'b0;
      // Written only in S_CMP: 0 in every other state, so a run's first
      // compare cycle never sees the last lane of a stopped one
      cmp_c_last_r <= 1'b0;

      if (abort_now) begin
        state_r    <= S_IDLE;
        active_r   <= 1'b0;
        aborted_r  <= 1'b1;
        too_many_r <= 1'b0;
        vectors_r  <= '0;
        p_r        <= '0;
        issue_r    <= 1'b0;
        // An abort in S_DONE_SET meets fail already final. A scheduled run
        // drops it to agree with its aborted report; a direct run keeps it,
        // as it always has.
        if (i_sched_run) begin
          fail_r <= 1'b0;
        end
      end else begin
        unique case (state_r)
          S_IDLE: begin
            if (i_start) begin
              state_r    <= S_PCALC;
              active_r   <= 1'b1;
              done_r     <= 1'b0;
              fail_r     <= 1'b0;
              too_many_r <= 1'b0;
              aborted_r  <= 1'b0;
              vectors_r  <= '0;
              p_r        <= '0;
            end
          end

          S_PCALC: begin
            p_r     <= p_calc;
            pmask_r <= ~({ICT_CODE_W{1'b1}} << p_calc);
            state_r <= S_LOAD;
          end

          S_LOAD: begin
            lane_r  <= '0;
            state_r <= S_GEN;
          end

          // One lane per cycle; the word goes to the RAM on its last slot
          S_GEN: begin
            acc_r[gen_slot] <= gen_tested ? gen_code : '0;
            lane_r          <= lane_r + D2D_LANE_W'(1);
            if (lane_r == D2D_LANE_W'(D2D_LANES - 1)) begin
              state_r <= S_FS_SWEEP;
              vec_r   <= '0;
              bidx_r  <= p_r - ICT_P_W'(1);
              word_r  <= '0;
              issue_r <= 1'b1;
            end
          end

          // Drive vector vec_r and store vector vec_r-1 in one pass
          S_FS_SWEEP: begin
            if (issue_r) begin
              word_r <= word_r + ICT_WORD_AW'(1);
              if (word_r == ICT_WORD_AW'(ICT_WORDS - 1)) begin
                issue_r <= 1'b0;
              end
            end
            s1_v_r    <= issue_r;
            s1_word_r <= word_r;
            s1_last_r <= issue_r && (word_r == ICT_WORD_AW'(ICT_WORDS - 1));
            if (s1_last_r) begin
              if (fs_drive) begin
                state_r  <= S_FS_WAIT;
                settle_r <= i_cfg.settle;
              end else begin
                state_r   <= S_CMP;
                vectors_r <= ICT_VEC_W'(p_r);
                lane_r    <= '0;
                issue_r   <= 1'b1;
              end
            end
          end

          S_FS_WAIT, S_SS_WAIT: begin
            settle_r <= settle_r - ICT_SETTLE_W'(1);
            if (settle_r == ICT_SETTLE_W'(1)) begin
              vec_r  <= vec_r + ICT_VEC_W'(1);
              bidx_r <= bidx_r - ICT_P_W'(1);
              if (state_r == S_FS_WAIT) begin
                state_r <= S_FS_SWEEP;
                word_r  <= '0;
                issue_r <= 1'b1;
              end else begin
                state_r <= S_PASS_GO;
              end
            end
          end

          // Compare: A issues, B selects the lane, C adds it to the table
          S_CMP: begin
            if (issue_r) begin
              lane_r <= lane_r + D2D_LANE_W'(1);
              if (lane_r == D2D_LANE_W'(D2D_LANES - 1)) begin
                issue_r <= 1'b0;
              end
            end
            cmp_b_v_r      <= issue_r;
            cmp_b_lane_r   <= lane_r;
            cmp_c_v_r      <= cmp_b_v_r;
            cmp_c_lane_r   <= cmp_b_lane_r;
            cmp_c_resp_r   <= cmp_b_resp;
            cmp_c_faulty_r <= tested(cmp_b_lane_r, i_cfg.n, i_cfg.s) && (cmp_b_resp != cmp_b_code);
            cmp_c_last_r   <= cmp_b_v_r && (cmp_b_lane_r == D2D_LANE_W'(D2D_LANES - 1));
            if (cmp_c_v_r && cmp_c_faulty_r
                && (tb_count == ICT_CNT_W'(ICT_GROUP_LANES))) begin
              state_r    <= S_FAIL_SET;
              too_many_r <= 1'b1;
              issue_r    <= 1'b0;
            end else if (cmp_c_last_r) begin
              if ((tb_count != '0) || add_valid) begin
                state_r <= S_PASS_GO;
                pass_r  <= PASS_GROUP;
              end else begin
                state_r <= S_FAIL_SET;
              end
            end
          end

          S_PASS_GO: begin
            if (cmd_ready) begin
              state_r <= S_PASS_WAIT;
            end
          end

          S_PASS_WAIT: begin
            if (cmd_done) begin
              state_r <= S_PASS_GO;
              unique case (pass_r)
                PASS_GROUP: begin
                  vectors_r <= vectors_r + second_total;
                  pass_r    <= PASS_SWEEP;
                  vec_r     <= '0;
                end
                PASS_SWEEP: begin
                  if (sweep_drive) begin
                    state_r  <= S_SS_WAIT;
                    settle_r <= i_cfg.settle;
                  end else begin
                    pass_r <= PASS_COUNT;
                  end
                end
                PASS_COUNT: pass_r <= PASS_KIND;
                PASS_KIND:  pass_r <= PASS_REMAP;
                default:    state_r <= S_FAIL_SET;
              endcase
            end
          end

          // Fail is final one cycle before done rises
          S_FAIL_SET: begin
            active_r <= 1'b0;
            fail_r   <= too_many_r || (tb_count != '0);
            state_r  <= S_DONE_SET;
          end

          S_DONE_SET: begin
            done_r  <= 1'b1;
            irq_r   <= 1'b1;
            state_r <= S_IDLE;
          end

          default: state_r <= S_IDLE;
        endcase
      end
    end
  end

  // ===========================================================================
  // Lane window select, registered
  // ===========================================================================
  logic [ICT_BEAT_W-1:0]  lane_rd_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_rd_slot_r <= '0;
    end else if (i_lane_rd) begin
      lane_rd_slot_r <= i_lane_rd_lane[ICT_BEAT_W-1:0];
    end
  end

  assign o_lane_rd_code = code_rdata[lane_rd_slot_r];
  assign o_lane_rd_resp = resp_rdata[lane_rd_slot_r];

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    o_result              = '0;
    o_result.busy         = (state_r != S_IDLE);
    o_result.done         = done_r;
    o_result.fail         = fail_r;
    o_result.too_many     = too_many_r;
    o_result.unrepairable = too_many_r || tb_unrep;
    o_result.aborted      = aborted_r;
    o_result.vectors      = vectors_r;
    o_result.p            = p_r;
    o_result.groups       = tb_groups;
    o_result.kmax         = tb_kmax;
    o_result.faulty       = tb_count;
    o_result.shorts       = tb_shorts;
    o_result.opens        = tb_opens;
    o_result.uncl         = tb_uncl;
  end

  assign o_done     = done_r;
  assign o_fail     = fail_r;
  assign o_irq_done = irq_r;
  assign o_run_end  = run_end_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_fail_before_done : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $rose(o_done) |-> $stable(o_fail));
  a_irq_with_done : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_irq_done |-> o_done);
  a_end_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_run_end |-> (state_r == S_IDLE) && (o_irq_done || aborted_r));
  a_sched_abort_no_fail : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (abort_now && i_sched_run) |=> !o_fail);
  a_idle_no_drive : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_IDLE) |=> !o_d2d_test_en || i_start);
  a_settle_min : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_FS_WAIT) |-> (i_cfg.settle >= ICT_SETTLE_W'(ICT_SETTLE_MIN)));
  a_vectors_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    vectors_r <= ICT_VEC_W'(ICT_VEC_MAX));

  // Table clear owed since reset
  logic clear_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_owed_r <= 1'b1;
    end else if (tb_clear) begin
      clear_owed_r <= 1'b0;
    end
  end

  a_clear_first : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (clear_owed_r && !tb_clear) |-> !add_valid);
`endif

endmodule
