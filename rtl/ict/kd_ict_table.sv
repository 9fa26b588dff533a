// =============================================================================
// kd_ict_table.sv : faulty-lane table, grouping, second set, diagnosis
// =============================================================================

module kd_ict_table
  import kd_pkg::*;
  import kd_ict_pkg::*;
(
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,
  input  logic                                         i_clear,

  // Configuration
  input  logic                                         i_inv,
  input  logic [ICT_S_W-1:0]                           i_s,

  // Faulty lanes, in lane order
  input  logic                                         i_add_valid,
  input  logic [D2D_LANE_W-1:0]                        i_add_lane,
  input  logic [ICT_CODE_W-1:0]                        i_add_resp,
  input  logic                                         i_add_seen0,
  input  logic                                         i_add_seen1,
  output logic [ICT_CNT_W-1:0]                         o_count,

  // Pass commands
  input  logic                                         i_cmd_valid,
  input  ict_pass_e                                    i_cmd,
  input  logic                                         i_drive,
  input  logic                                         i_store,
  input  logic [ICT_VEC_W-1:0]                         i_vec,
  output logic                                         o_cmd_ready,
  output logic                                         o_cmd_done,

  // Lanes
  output logic                                         o_set_valid,
  output logic [D2D_LANE_W-1:0]                        o_set_lane,
  output logic [D2D_LANE_W-1:0]                        o_pick_lane,
  input  logic                                         i_pick_bit,

  // Results
  output logic [ICT_CNT_W-1:0]                         o_groups,
  output logic [ICT_CNT_W-1:0]                         o_kmax,
  output logic [ICT_CNT_W-1:0]                         o_shorts,
  output logic [ICT_CNT_W-1:0]                         o_opens,
  output logic [ICT_CNT_W-1:0]                         o_uncl,
  output logic                                         o_unrepairable,
  output logic [D2D_SPARE_LANES-1:0]                   o_remap_valid,
  output logic [D2D_SPARE_LANES-1:0][D2D_LANE_W-1:0]   o_remap_lane,

  // Window read, answer one cycle later
  input  logic [ICT_ENTRY_W-1:0]                       i_rd_idx,
  output logic                                         o_rd_valid,
  output ict_entry_t                                   o_rd_entry
);

  localparam int unsigned N_ENT    = ICT_GROUP_LANES;
  localparam int unsigned CHUNK    = 8;
  localparam int unsigned N_CHUNK  = N_ENT / CHUNK;
  localparam int unsigned CHUNK_AW = $clog2(N_CHUNK);
  localparam int unsigned CHUNK_BW = $clog2(CHUNK);
  localparam int unsigned PCNT_W   = $clog2(CHUNK + 1);

  typedef enum logic [2:0] {
    T_IDLE,
    T_GROUP,
    T_SWEEP,
    T_COUNT,
    T_KIND,
    T_REMAP
  } tstate_e;

  // ===========================================================================
  // Entry storage
  // ===========================================================================
  logic [N_ENT-1:0][D2D_LANE_W-1:0]  lane_r;
  logic [N_ENT-1:0][ICT_CODE_W-1:0]  resp_r;
  logic [N_ENT-1:0][ICT_ENTRY_W-1:0] member_r;
  logic [N_ENT-1:0][ICT_ENTRY_W-1:0] gid_r;
  logic [N_ENT-1:0][ICT_ENTRY_W-1:0] cls_r;
  logic [N_ENT-1:0][ICT_ENTRY_W-1:0] sid_r;
  ict_kind_e [N_ENT-1:0]             kind_r;
  logic [N_ENT-1:0]                  seen0_r;
  logic [N_ENT-1:0]                  seen1_r;
  logic [N_ENT-1:0]                  level_r;

  logic [ICT_CNT_W-1:0]              count_r;
  logic [ICT_CNT_W-1:0]              nfunc_r;
  logic [D2D_SPARE_LANES-1:0]        spare_bad_r;
  logic                              grouped_r;
  logic                              classified_r;

  tstate_e                           state_r;
  logic [ICT_CNT_W-1:0]              iss_r;
  logic                              iss_busy_r;
  logic                              pass_last;
  logic                              done_r;

  // ===========================================================================
  // Pass issue counter
  // ===========================================================================
  // One entry enters the pass pipeline per cycle; each pass reports done when
  // its own tail stage has retired the last entry.
  logic                              iss_valid;
  logic [ICT_ENTRY_W-1:0]            iss_idx;

  assign iss_valid = iss_busy_r && (iss_r < count_r);
  assign iss_idx   = iss_r[ICT_ENTRY_W-1:0];
  assign o_cmd_ready = (state_r == T_IDLE);

  // ===========================================================================
  // Group pass: G1 key, G2 compare, G3 chunk counts, G4 reduce, G5 number
  // ===========================================================================
  logic                              g1_v_r;
  logic [ICT_ENTRY_W-1:0]            g1_idx_r;
  logic [ICT_CODE_W-1:0]             g1_key_r;
  logic [N_ENT-1:0]                  g1_lt_r;
  logic                              g2_v_r;
  logic [ICT_ENTRY_W-1:0]            g2_idx_r;
  logic [N_ENT-1:0]                  g2_match_r;
  logic                              g3_v_r;
  logic [ICT_ENTRY_W-1:0]            g3_idx_r;
  logic [N_CHUNK-1:0][PCNT_W-1:0]    g3_pc_r;
  logic [N_CHUNK-1:0]                g3_nz_r;
  logic [N_CHUNK-1:0][CHUNK_BW-1:0]  g3_lo_r;
  logic                              g4_v_r;
  logic [ICT_ENTRY_W-1:0]            g4_idx_r;
  logic [ICT_ENTRY_W-1:0]            g4_member_r;
  logic [ICT_ENTRY_W-1:0]            g4_leader_r;
  logic                              g4_is_leader_r;
  logic [ICT_CNT_W-1:0]              groups_r;
  logic [ICT_CNT_W-1:0]              kmax_r;

  logic [N_ENT-1:0]                  g2_match;
  logic [N_CHUNK-1:0][PCNT_W-1:0]    g3_pc;
  logic [N_CHUNK-1:0]                g3_nz;
  logic [N_CHUNK-1:0][CHUNK_BW-1:0]  g3_lo;
  logic [ICT_CNT_W-1:0]              g4_sum;
  logic [CHUNK_AW-1:0]               g4_chunk;
  logic [ICT_ENTRY_W-1:0]            g5_gid;

  always_comb begin
    for (int j = 0; j < N_ENT; j++) begin
      g2_match[j] = g1_lt_r[j] && (resp_r[j] == g1_key_r);
    end
  end

  always_comb begin
    for (int c = 0; c < N_CHUNK; c++) begin
      g3_pc[c] = '0;
      g3_lo[c] = '0;
      for (int b = CHUNK - 1; b >= 0; b--) begin
        g3_pc[c] = g3_pc[c] + PCNT_W'(g2_match_r[c*CHUNK+b]);
        if (g2_match_r[c*CHUNK+b]) begin
          g3_lo[c] = CHUNK_BW'(b);
        end
      end
      g3_nz[c] = |g2_match_r[c*CHUNK+:CHUNK];
    end
  end

  always_comb begin
    g4_sum   = '0;
    g4_chunk = '0;
    for (int c = N_CHUNK - 1; c >= 0; c--) begin
      g4_sum = g4_sum + ICT_CNT_W'(g3_pc_r[c]);
      if (g3_nz_r[c]) begin
        g4_chunk = CHUNK_AW'(c);
      end
    end
  end

  assign g5_gid = g4_is_leader_r ? groups_r[ICT_ENTRY_W-1:0] : gid_r[g4_leader_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g1_v_r         <= 1'b0;
      g1_idx_r       <= '0;
      g1_key_r       <= '0;
      g1_lt_r        <= '0;
      g2_v_r         <= 1'b0;
      g2_idx_r       <= '0;
      g2_match_r     <= '0;
      g3_v_r         <= 1'b0;
      g3_idx_r       <= '0;
      g3_pc_r        <= '0;
      g3_nz_r        <= '0;
      g3_lo_r        <= '0;
      g4_v_r         <= 1'b0;
      g4_idx_r       <= '0;
      g4_member_r    <= '0;
      g4_leader_r    <= '0;
      g4_is_leader_r <= 1'b0;
    end else begin
      g1_v_r         <= iss_valid && (state_r == T_GROUP);
      g1_idx_r       <= iss_idx;
      g1_key_r       <= resp_r[iss_idx];
      g1_lt_r        <= ~({N_ENT{1'b1}} << iss_idx);
      g2_v_r         <= g1_v_r;
      g2_idx_r       <= g1_idx_r;
      g2_match_r     <= g2_match;
      g3_v_r         <= g2_v_r;
      g3_idx_r       <= g2_idx_r;
      g3_pc_r        <= g3_pc;
      g3_nz_r        <= g3_nz;
      g3_lo_r        <= g3_lo;
      g4_v_r         <= g3_v_r;
      g4_idx_r       <= g3_idx_r;
      g4_member_r    <= g4_sum[ICT_ENTRY_W-1:0];
      g4_leader_r    <= {g4_chunk, g3_lo_r[g4_chunk]};
      g4_is_leader_r <= !(|g3_nz_r);
    end
  end

  // ===========================================================================
  // Sweep pass: S1 fields, S2 drive, S3 refine
  // ===========================================================================
  // Partition refinement: the class of an entry after a vector is looked up
  // by {class before, bit read}, so equal full responses end in equal classes
  // without comparing response words.
  logic                              drive_member_r;
  logic                              drive_group_r;
  logic                              store_r;
  logic [ICT_ENTRY_W-1:0]            sel_r;
  logic                              s1_v_r;
  logic [ICT_ENTRY_W-1:0]            s1_idx_r;
  logic [D2D_LANE_W-1:0]             s1_lane_r;
  logic [ICT_ENTRY_W-1:0]            s1_member_r;
  logic [ICT_ENTRY_W-1:0]            s1_gid_r;
  logic [ICT_ENTRY_W-1:0]            s1_cls_r;
  logic                              s2_v_r;
  logic [ICT_ENTRY_W-1:0]            s2_idx_r;
  logic [ICT_ENTRY_W-1:0]            s2_cls_r;
  logic                              s2_drive_r;
  logic [D2D_LANE_W-1:0]             s2_lane_r;
  logic                              s3_v_r;
  logic [ICT_ENTRY_W-1:0]            s3_idx_r;
  logic [ICT_ENTRY_W-1:0]            s3_cls_r;
  logic [ICT_KEYS-1:0]               map_valid_r;
  logic [ICT_KEYS-1:0][ICT_ENTRY_W-1:0] map_id_r;
  logic [ICT_CNT_W-1:0]              next_cls_r;
  logic [ICT_KEY_W-1:0]              s3_key;
  logic [ICT_ENTRY_W-1:0]            s3_new_cls;

  assign s3_key     = {s3_cls_r, i_pick_bit};
  assign s3_new_cls = map_valid_r[s3_key] ? map_id_r[s3_key] : next_cls_r[ICT_ENTRY_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_v_r      <= 1'b0;
      s1_idx_r    <= '0;
      s1_lane_r   <= '0;
      s1_member_r <= '0;
      s1_gid_r    <= '0;
      s1_cls_r    <= '0;
      s2_v_r      <= 1'b0;
      s2_idx_r    <= '0;
      s2_cls_r    <= '0;
      s2_drive_r  <= 1'b0;
      s2_lane_r   <= '0;
      s3_v_r      <= 1'b0;
      s3_idx_r    <= '0;
      s3_cls_r    <= '0;
    end else begin
      s1_v_r      <= iss_valid && (state_r == T_SWEEP);
      s1_idx_r    <= iss_idx;
      s1_lane_r   <= lane_r[iss_idx];
      s1_member_r <= member_r[iss_idx];
      s1_gid_r    <= gid_r[iss_idx];
      s1_cls_r    <= cls_r[iss_idx];
      s2_v_r      <= s1_v_r;
      s2_idx_r    <= s1_idx_r;
      s2_cls_r    <= s1_cls_r;
      s2_lane_r   <= s1_lane_r;
      s2_drive_r  <= s1_v_r && ((drive_member_r && (s1_member_r == sel_r))
                             || (drive_group_r && (s1_gid_r == sel_r)));
      s3_v_r      <= s2_v_r;
      s3_idx_r    <= s2_idx_r;
      s3_cls_r    <= s2_cls_r;
    end
  end

  assign o_set_valid = s2_drive_r;
  assign o_set_lane  = s2_lane_r;
  assign o_pick_lane = s1_lane_r;

  // ===========================================================================
  // Count and kind passes: C1 read, C2 update
  // ===========================================================================
  logic                              c1_v_r;
  logic [ICT_ENTRY_W-1:0]            c1_idx_r;
  logic [ICT_ENTRY_W-1:0]            c1_cls_r;
  logic                              c1_open_r;
  logic                              c1_level_r;
  logic [N_ENT-1:0][ICT_CNT_W-1:0]   csize_r;
  logic [N_ENT-1:0]                  snum_valid_r;
  logic [N_ENT-1:0][ICT_ENTRY_W-1:0] snum_r;
  logic [ICT_CNT_W-1:0]              shorts_r;
  logic [ICT_CNT_W-1:0]              opens_r;
  logic [ICT_CNT_W-1:0]              uncl_r;
  ict_kind_e                         c2_kind;
  logic [ICT_ENTRY_W-1:0]            c2_sid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_v_r     <= 1'b0;
      c1_idx_r   <= '0;
      c1_cls_r   <= '0;
      c1_open_r  <= 1'b0;
      c1_level_r <= 1'b0;
    end else begin
      c1_v_r     <= iss_valid && ((state_r == T_COUNT) || (state_r == T_KIND));
      c1_idx_r   <= iss_idx;
      c1_cls_r   <= cls_r[iss_idx];
      c1_open_r  <= !(seen0_r[iss_idx] && seen1_r[iss_idx]);
      c1_level_r <= seen1_r[iss_idx] ^ i_inv;
    end
  end

  always_comb begin
    c2_sid = snum_valid_r[c1_cls_r] ? snum_r[c1_cls_r] : shorts_r[ICT_ENTRY_W-1:0];
    if (c1_open_r) begin
      c2_kind = KIND_OPEN;
    end else if (csize_r[c1_cls_r] >= ICT_CNT_W'(2)) begin
      c2_kind = KIND_SHORT;
    end else begin
      c2_kind = KIND_UNCL;
    end
  end

  // ===========================================================================
  // Remap pass: one spare per cycle
  // ===========================================================================
  logic [ICT_SPARE_IDX_W-1:0]        spare_r;
  logic [ICT_CNT_W-1:0]              used_r;
  logic                              spare_good;
  logic [D2D_SPARE_LANES-1:0]        remap_valid_r;
  logic [D2D_SPARE_LANES-1:0][D2D_LANE_W-1:0] remap_lane_r;
  logic                              unrep_r;

  assign spare_good = (ICT_S_W'(spare_r) < i_s) && !spare_bad_r[spare_r];

  // ===========================================================================
  // Pass control and storage writes
  // ===========================================================================
  always_comb begin
    pass_last = 1'b0;
    unique case (state_r)
      T_GROUP: pass_last = (g4_v_r && (ICT_CNT_W'(g4_idx_r) == count_r - ICT_CNT_W'(1)))
                        || (count_r == '0);
      T_SWEEP: pass_last = (s3_v_r && (ICT_CNT_W'(s3_idx_r) == count_r - ICT_CNT_W'(1)))
                        || (count_r == '0);
      T_COUNT, T_KIND: pass_last = (c1_v_r && (ICT_CNT_W'(c1_idx_r) == count_r - ICT_CNT_W'(1)))
                                || (count_r == '0);
      T_REMAP: pass_last = (spare_r == ICT_SPARE_IDX_W'(D2D_SPARE_LANES - 1));
      default: pass_last = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= T_IDLE;
      iss_r          <= '0;
      iss_busy_r     <= 1'b0;
      done_r         <= 1'b0;
      count_r        <= '0;
      nfunc_r        <= '0;
      spare_bad_r    <= '0;
      grouped_r      <= 1'b0;
      classified_r   <= 1'b0;
      groups_r       <= '0;
      kmax_r         <= '0;
      drive_member_r <= 1'b0;
      drive_group_r  <= 1'b0;
      store_r        <= 1'b0;
      sel_r          <= '0;
      map_valid_r    <= '0;
      next_cls_r     <= '0;
      csize_r        <= '0;
      snum_valid_r   <= '0;
      shorts_r       <= '0;
      opens_r        <= '0;
      uncl_r         <= '0;
      spare_r        <= '0;
      used_r         <= '0;
      remap_valid_r  <= '0;
      remap_lane_r   <= '0;
      unrep_r        <= 1'b0;
    end else begin
      done_r <= 1'b0;

      if (iss_valid) begin
        iss_r <= iss_r + ICT_CNT_W'(1);
      end

      if (i_clear) begin
        state_r       <= T_IDLE;
        iss_busy_r    <= 1'b0;
        count_r       <= '0;
        nfunc_r       <= '0;
        spare_bad_r   <= '0;
        grouped_r     <= 1'b0;
        classified_r  <= 1'b0;
        groups_r      <= '0;
        kmax_r        <= '0;
        shorts_r      <= '0;
        opens_r       <= '0;
        uncl_r        <= '0;
        remap_valid_r <= '0;
        unrep_r       <= 1'b0;
        next_cls_r    <= '0;
      end else begin
        // Table fill
        if (i_add_valid && (count_r < ICT_CNT_W'(N_ENT))) begin
          count_r <= count_r + ICT_CNT_W'(1);
          if (i_add_lane < D2D_LANE_W'(D2D_FUNC_LANES)) begin
            nfunc_r <= nfunc_r + ICT_CNT_W'(1);
          end else begin
            spare_bad_r[i_add_lane[ICT_SPARE_IDX_W-1:0]] <= 1'b1;
          end
        end

        // Pass start
        if (i_cmd_valid && (state_r == T_IDLE)) begin
          iss_r      <= '0;
          iss_busy_r <= 1'b1;
          unique case (i_cmd)
            PASS_GROUP: begin
              state_r  <= T_GROUP;
              groups_r <= '0;
              kmax_r   <= '0;
            end
            PASS_SWEEP: begin
              state_r        <= T_SWEEP;
              drive_member_r <= i_drive && (ICT_CNT_W'(i_vec) < kmax_r);
              drive_group_r  <= i_drive && (ICT_CNT_W'(i_vec) >= kmax_r)
                                && (groups_r > ICT_CNT_W'(1));
              sel_r          <= (ICT_CNT_W'(i_vec) < kmax_r)
                                ? ICT_ENTRY_W'(i_vec)
                                : ICT_ENTRY_W'(ICT_CNT_W'(i_vec) - kmax_r);
              store_r        <= i_store;
              map_valid_r    <= '0;
              next_cls_r     <= '0;
            end
            PASS_COUNT: begin
              state_r <= T_COUNT;
              csize_r <= '0;
            end
            PASS_KIND: begin
              state_r      <= T_KIND;
              snum_valid_r <= '0;
              shorts_r     <= '0;
              opens_r      <= '0;
              uncl_r       <= '0;
            end
            default: begin
              state_r       <= T_REMAP;
              iss_busy_r    <= 1'b0;
              spare_r       <= '0;
              used_r        <= '0;
              remap_valid_r <= '0;
            end
          endcase
        end

        // Group numbering
        if (g4_v_r) begin
          if (g4_is_leader_r) begin
            groups_r <= groups_r + ICT_CNT_W'(1);
          end
          if (ICT_CNT_W'(g4_member_r) >= kmax_r) begin
            kmax_r <= ICT_CNT_W'(g4_member_r) + ICT_CNT_W'(1);
          end
        end

        // Refinement
        if (s3_v_r && store_r && !map_valid_r[s3_key]) begin
          map_valid_r[s3_key] <= 1'b1;
          next_cls_r          <= next_cls_r + ICT_CNT_W'(1);
        end

        // Class sizes and kinds
        if (c1_v_r && (state_r == T_COUNT)) begin
          csize_r[c1_cls_r] <= csize_r[c1_cls_r] + ICT_CNT_W'(1);
        end
        if (c1_v_r && (state_r == T_KIND)) begin
          unique case (c2_kind)
            KIND_OPEN:  opens_r <= opens_r + ICT_CNT_W'(1);
            KIND_SHORT: begin
              if (!snum_valid_r[c1_cls_r]) begin
                snum_valid_r[c1_cls_r] <= 1'b1;
                shorts_r               <= shorts_r + ICT_CNT_W'(1);
              end
            end
            default:    uncl_r <= uncl_r + ICT_CNT_W'(1);
          endcase
        end

        // Remap
        if (state_r == T_REMAP) begin
          spare_r <= spare_r + ICT_SPARE_IDX_W'(1);
          if (spare_good && (used_r < nfunc_r)) begin
            remap_valid_r[spare_r] <= 1'b1;
            remap_lane_r[spare_r]  <= lane_r[used_r[ICT_ENTRY_W-1:0]];
            used_r                 <= used_r + ICT_CNT_W'(1);
          end
        end

        // Pass end
        if ((state_r != T_IDLE) && pass_last) begin
          state_r    <= T_IDLE;
          iss_busy_r <= 1'b0;
          done_r     <= 1'b1;
          unique case (state_r)
            T_GROUP: grouped_r <= 1'b1;
            T_KIND:  classified_r <= 1'b1;
            T_REMAP: unrep_r <= (nfunc_r > (used_r + ICT_CNT_W'(spare_good && (used_r < nfunc_r))));
            default: ;
          endcase
        end
      end
    end
  end

  // Entry arrays carry data only; every read is qualified by count or pass
  always_ff @(posedge i_clk) begin
    if (i_add_valid && !i_clear && (count_r < ICT_CNT_W'(N_ENT))) begin
      lane_r[count_r[ICT_ENTRY_W-1:0]]  <= i_add_lane;
      resp_r[count_r[ICT_ENTRY_W-1:0]]  <= i_add_resp;
      seen0_r[count_r[ICT_ENTRY_W-1:0]] <= i_add_seen0;
      seen1_r[count_r[ICT_ENTRY_W-1:0]] <= i_add_seen1;
    end
    if (g4_v_r) begin
      gid_r[g4_idx_r]    <= g5_gid;
      cls_r[g4_idx_r]    <= g5_gid;
      member_r[g4_idx_r] <= g4_member_r;
    end
    if (s3_v_r && store_r) begin
      cls_r[s3_idx_r] <= s3_new_cls;
      if (i_pick_bit) begin
        seen1_r[s3_idx_r] <= 1'b1;
      end else begin
        seen0_r[s3_idx_r] <= 1'b1;
      end
    end
    if (s3_v_r && store_r && !map_valid_r[s3_key]) begin
      map_id_r[s3_key] <= next_cls_r[ICT_ENTRY_W-1:0];
    end
    if (c1_v_r && (state_r == T_KIND)) begin
      kind_r[c1_idx_r]  <= c2_kind;
      sid_r[c1_idx_r]   <= c2_sid;
      level_r[c1_idx_r] <= c1_level_r;
      if ((c2_kind == KIND_SHORT) && !snum_valid_r[c1_cls_r]) begin
        snum_r[c1_cls_r] <= shorts_r[ICT_ENTRY_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Window read
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_valid <= 1'b0;
      o_rd_entry <= '0;
    end else begin
      o_rd_valid <= (ICT_CNT_W'(i_rd_idx) < count_r);
      o_rd_entry <= '0;
      if (ICT_CNT_W'(i_rd_idx) < count_r) begin
        o_rd_entry.lane <= lane_r[i_rd_idx];
        o_rd_entry.resp <= resp_r[i_rd_idx];
        if (grouped_r) begin
          o_rd_entry.group  <= gid_r[i_rd_idx];
          o_rd_entry.member <= member_r[i_rd_idx];
        end
        if (classified_r) begin
          o_rd_entry.kind     <= kind_r[i_rd_idx];
          o_rd_entry.short_id <= (kind_r[i_rd_idx] == KIND_SHORT) ? sid_r[i_rd_idx] : '0;
          o_rd_entry.level    <= (kind_r[i_rd_idx] == KIND_OPEN) ? level_r[i_rd_idx] : 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_count        = count_r;
  assign o_cmd_done     = done_r;
  assign o_groups       = groups_r;
  assign o_kmax         = kmax_r;
  assign o_shorts       = shorts_r;
  assign o_opens        = opens_r;
  assign o_uncl         = uncl_r;
  assign o_unrepairable = unrep_r;
  assign o_remap_valid  = remap_valid_r;
  always_comb begin
    for (int i = 0; i < D2D_SPARE_LANES; i++) begin
      o_remap_lane[i] = remap_valid_r[i] ? remap_lane_r[i] : '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_cmd_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid |-> (state_r == T_IDLE));
  a_add_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_add_valid |-> (count_r < ICT_CNT_W'(N_ENT)));
  a_add_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_add_valid && (count_r != '0) && !i_clear)
    |-> (i_add_lane > lane_r[count_r[ICT_ENTRY_W-1:0] - ICT_ENTRY_W'(1)]));
  a_leader_before : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (g4_v_r && !g4_is_leader_r) |-> (g4_leader_r < g4_idx_r));
  a_classes : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    next_cls_r <= count_r);
`endif

endmodule
