// =============================================================================
// kd_fuse_boot.sv : lifecycle read and repair broadcast at boot
// =============================================================================

module kd_fuse_boot
  import kd_pkg::*;
  import kd_fuse_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  logic                                i_start,

  // Macro port
  output logic                                o_cmd_valid,
  input  logic                                i_cmd_ready,
  output logic [FUSE_AW-1:0]                  o_cmd_addr,
  input  logic                                i_rsp_valid,
  input  logic [DATA_W-1:0]                   i_rsp_data,

  // Repair broadcast to the March op buses
  output logic [NUM_MBIST-1:0]                o_mop_valid,
  input  logic [NUM_MBIST-1:0]                i_mop_ready,
  output mop_t                                o_mop,

  // Results
  output logic                                o_busy,
  output logic                                o_done,
  output logic                                o_lc_valid,
  output logic                                o_lc_unlocked,
  output logic                                o_lc_consistent,
  output logic                                o_crc_error,
  output logic                                o_region_error,
  output logic [7:0]                          o_blocks_found,
  output logic [7:0]                          o_blocks_applied,
  output logic [7:0]                          o_blocks_failed,
  output logic [7:0]                          o_blocks_void,
  output logic [FUSE_AW:0]                    o_next_free
);

  typedef enum logic [3:0] {
    BOOT_IDLE,
    BOOT_LC_READ,
    BOOT_LC_WAIT,
    BOOT_HDR_READ,
    BOOT_HDR_WAIT,
    BOOT_CRC_READ,
    BOOT_CRC_WAIT,
    BOOT_CRC_SHIFT,
    BOOT_CHECK,
    BOOT_DEC_READ,
    BOOT_DEC_WAIT,
    BOOT_DEC_SHIFT,
    BOOT_SKIP,
    BOOT_DONE
  } boot_state_e;

  typedef enum logic [2:0] {
    FIELD_MEM_ID,
    FIELD_COUNT,
    FIELD_IS_COL,
    FIELD_INDEX,
    FIELD_RETIRED,
    FIELD_TARGET
  } field_e;

  localparam int unsigned WORD_CNT_W = $clog2(DATA_W + 1);

  boot_state_e                  state_r;
  logic [1:0]                   lc_index_r;
  logic [DATA_W-1:0]            lc_first_r;
  logic                         lc_consistent_r;
  logic                         lc_valid_r;
  logic                         lc_unlocked_r;

  logic [FUSE_AW:0]             ptr_r;
  logic [FUSE_AW:0]             words_r;
  logic [FUSE_AW:0]             word_index_r;
  logic [PAYLOAD_BITS_W-1:0]    hdr_bits_r;
  logic                         crc_word_r;
  logic                         void_r;

  logic [DATA_W-1:0]            shift_r;
  logic [WORD_CNT_W-1:0]        shift_left_r;
  logic [DATA_W-1:0]            crc_r;
  logic [PAYLOAD_BITS_W-1:0]    payload_left_r;

  field_e                       field_r;
  logic [ROW_TARGET_W-1:0]      acc_r;
  logic [3:0]                   acc_count_r;
  logic [MEM_ID_W-1:0]          mem_id_r;
  logic [ENTRY_COUNT_W-1:0]     entries_left_r;
  logic                         is_col_r;
  logic [ENTRY_INDEX_W-1:0]     index_r;
  logic                         emit_r;
  mop_t                         mop_r;

  logic                         crc_error_r;
  logic                         region_error_r;
  logic [7:0]                   found_r;
  logic [7:0]                   applied_r;
  logic [7:0]                   failed_r;
  logic [7:0]                   void_count_r;

  logic [FUSE_AW:0]             hdr_words;
  logic [FUSE_AW:0]             room_words;
  logic                         hdr_fits;
  logic                         hdr_marker_ones;
  logic [3:0]                   field_width;
  logic [ROW_TARGET_W-1:0]      acc_next;
  logic                         field_complete;
  logic                         consume;
  logic [1:0]                   mop_controller;
  logic [FUSE_AW:0]             cmd_addr_now;

  // ---------------------------------------------------------------------------
  // Header decode
  // ---------------------------------------------------------------------------
  // The record count is for software; the decoder walks the bit length
  /* verilator lint_off UNUSEDSIGNAL */
  block_hdr_t rsp_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rsp_hdr = block_hdr_t'(i_rsp_data);

  // The length is compared in bits against the payload room left behind the
  // pointer, so every value of the bits field is checked in full and the
  // room is formed from flops alone. The word count is used only once the
  // header fits, when it is at most 508.
  assign hdr_words  = (FUSE_AW + 1)'((32'(rsp_hdr.bits) + 32'd31) >> 5);
  assign room_words = (FUSE_AW + 1)'(FUSE_WORDS - 2) - ptr_r;
  assign hdr_fits   = (ptr_r <= (FUSE_AW + 1)'(FUSE_WORDS - 2))
                      && (32'(rsp_hdr.bits) <= (32'(room_words) << 5));

  // Block, void and damaged markers hold every one of BLOCK_MARKER
  assign hdr_marker_ones = (rsp_hdr.marker & BLOCK_MARKER) == BLOCK_MARKER;

  // ---------------------------------------------------------------------------
  // Record field decode
  // ---------------------------------------------------------------------------
  always_comb begin
    field_width = 4'd1;
    case (field_r)
      FIELD_MEM_ID:  field_width = 4'(MEM_ID_W);
      FIELD_COUNT:   field_width = 4'(ENTRY_COUNT_W);
      FIELD_IS_COL:  field_width = 4'd1;
      FIELD_INDEX:   field_width = 4'(ENTRY_INDEX_W);
      FIELD_RETIRED: field_width = 4'd1;
      FIELD_TARGET:  field_width = is_col_r ? 4'(COL_TARGET_W) : 4'(ROW_TARGET_W);
      default:       field_width = 4'd1;
    endcase
  end

  assign consume        = (state_r == BOOT_DEC_SHIFT) && !emit_r
                          && (shift_left_r != '0) && (payload_left_r != '0);
  assign acc_next       = acc_r | (ROW_TARGET_W'(shift_r[0]) << acc_count_r);
  assign field_complete = consume && ((acc_count_r + 4'd1) == field_width);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= BOOT_IDLE;
      lc_index_r      <= '0;
      lc_first_r      <= '0;
      lc_consistent_r <= 1'b0;
      lc_valid_r      <= 1'b0;
      lc_unlocked_r   <= 1'b0;
      ptr_r           <= (FUSE_AW + 1)'(REPAIR_BASE);
      words_r         <= '0;
      word_index_r    <= '0;
      hdr_bits_r      <= '0;
      crc_word_r      <= 1'b0;
      void_r          <= 1'b0;
      shift_r         <= '0;
      shift_left_r    <= '0;
      crc_r           <= CRC_INIT;
      payload_left_r  <= '0;
      crc_error_r     <= 1'b0;
      region_error_r  <= 1'b0;
      found_r         <= '0;
      applied_r       <= '0;
      failed_r        <= '0;
      void_count_r    <= '0;
    end else begin
      lc_valid_r     <= 1'b0;
      crc_error_r    <= 1'b0;
      region_error_r <= 1'b0;
      case (state_r)
        BOOT_IDLE: begin
          if (i_start) begin
            state_r         <= BOOT_LC_READ;
            lc_index_r      <= '0;
            lc_consistent_r <= 1'b1;
            ptr_r           <= (FUSE_AW + 1)'(REPAIR_BASE);
            found_r         <= '0;
            applied_r       <= '0;
            failed_r        <= '0;
            void_count_r    <= '0;
          end
        end

        // Lifecycle copies
        BOOT_LC_READ: begin
          if (i_cmd_ready) begin
            state_r <= BOOT_LC_WAIT;
          end
        end
        BOOT_LC_WAIT: begin
          if (i_rsp_valid) begin
            if (lc_index_r == '0) begin
              lc_first_r <= i_rsp_data;
            end else if (i_rsp_data != lc_first_r) begin
              lc_consistent_r <= 1'b0;
            end
            if (lc_index_r == 2'(LIFECYCLE_COPIES - 1)) begin
              state_r       <= BOOT_HDR_READ;
              lc_valid_r    <= 1'b1;
              lc_unlocked_r <= lc_consistent_r && (i_rsp_data == lc_first_r)
                               && (lc_first_r == LC_BLANK);
            end else begin
              state_r    <= BOOT_LC_READ;
              lc_index_r <= lc_index_r + 2'd1;
            end
          end
        end

        // Block header
        BOOT_HDR_READ: begin
          if (ptr_r >= (FUSE_AW + 1)'(FUSE_WORDS)) begin
            state_r <= BOOT_DONE;
          end else if (i_cmd_ready) begin
            state_r <= BOOT_HDR_WAIT;
          end
        end
        BOOT_HDR_WAIT: begin
          if (i_rsp_valid) begin
            hdr_bits_r <= rsp_hdr.bits;
            if (i_rsp_data == '0) begin
              state_r <= BOOT_DONE;
            end else if (!hdr_marker_ones || !hdr_fits) begin
              // Without a trusted length the rest of the region cannot be
              // walked, so the region is closed as full.
              state_r        <= BOOT_DONE;
              region_error_r <= 1'b1;
              ptr_r          <= (FUSE_AW + 1)'(FUSE_WORDS);
            end else if (rsp_hdr.marker != BLOCK_MARKER) begin
              // A void or damaged block is skipped by its length, which fits
              // the region here
              state_r <= BOOT_SKIP;
              words_r <= hdr_words;
              void_r  <= (rsp_hdr.marker == VOID_MARKER);
            end else begin
              state_r      <= BOOT_CRC_SHIFT;
              found_r      <= found_r + 8'd1;
              words_r      <= hdr_words;
              word_index_r <= '0;
              crc_word_r   <= 1'b0;
              crc_r        <= CRC_INIT;
              shift_r      <= i_rsp_data;
              shift_left_r <= WORD_CNT_W'(DATA_W);
            end
          end
        end

        // CRC pass over header and payload
        BOOT_CRC_SHIFT: begin
          crc_r        <= crc_bit(crc_r, shift_r[0]);
          shift_r      <= shift_r >> 1;
          shift_left_r <= shift_left_r - WORD_CNT_W'(1);
          if (shift_left_r == WORD_CNT_W'(1)) begin
            state_r <= BOOT_CRC_READ;
          end
        end
        BOOT_CRC_READ: begin
          if (i_cmd_ready) begin
            state_r    <= BOOT_CRC_WAIT;
            crc_word_r <= (word_index_r == words_r);
          end
        end
        BOOT_CRC_WAIT: begin
          if (i_rsp_valid) begin
            if (crc_word_r) begin
              state_r <= BOOT_CHECK;
              shift_r <= i_rsp_data;
            end else begin
              state_r      <= BOOT_CRC_SHIFT;
              shift_r      <= i_rsp_data;
              shift_left_r <= WORD_CNT_W'(DATA_W);
              word_index_r <= word_index_r + (FUSE_AW + 1)'(1);
            end
          end
        end
        BOOT_CHECK: begin
          word_index_r   <= '0;
          payload_left_r <= hdr_bits_r;
          if (shift_r != ~crc_r) begin
            state_r     <= BOOT_HDR_READ;
            crc_error_r <= 1'b1;
            failed_r    <= failed_r + 8'd1;
            ptr_r       <= ptr_r + (FUSE_AW + 1)'(2) + words_r;
          end else if (words_r == '0) begin
            state_r   <= BOOT_HDR_READ;
            applied_r <= applied_r + 8'd1;
            ptr_r     <= ptr_r + (FUSE_AW + 1)'(2);
          end else begin
            state_r <= BOOT_DEC_READ;
          end
        end

        // Decode pass
        BOOT_DEC_READ: begin
          if (i_cmd_ready) begin
            state_r <= BOOT_DEC_WAIT;
          end
        end
        BOOT_DEC_WAIT: begin
          if (i_rsp_valid) begin
            state_r      <= BOOT_DEC_SHIFT;
            shift_r      <= i_rsp_data;
            shift_left_r <= WORD_CNT_W'(DATA_W);
            word_index_r <= word_index_r + (FUSE_AW + 1)'(1);
          end
        end
        BOOT_DEC_SHIFT: begin
          if (consume) begin
            shift_r        <= shift_r >> 1;
            shift_left_r   <= shift_left_r - WORD_CNT_W'(1);
            payload_left_r <= payload_left_r - PAYLOAD_BITS_W'(1);
          end
          if (!emit_r && (payload_left_r == '0)) begin
            state_r   <= BOOT_HDR_READ;
            applied_r <= applied_r + 8'd1;
            ptr_r     <= ptr_r + (FUSE_AW + 1)'(2) + words_r;
          end else if (!emit_r && (shift_left_r == '0)) begin
            state_r <= BOOT_DEC_READ;
          end
        end

        BOOT_SKIP: begin
          state_r <= BOOT_HDR_READ;
          ptr_r   <= ptr_r + (FUSE_AW + 1)'(2) + words_r;
          if (void_r) begin
            void_count_r <= void_count_r + 8'd1;
          end else begin
            crc_error_r <= 1'b1;
            found_r     <= found_r + 8'd1;
            failed_r    <= failed_r + 8'd1;
          end
        end

        BOOT_DONE: begin
          state_r <= BOOT_DONE;
        end

        default: state_r <= BOOT_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Record decoder
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      field_r        <= FIELD_MEM_ID;
      acc_r          <= '0;
      acc_count_r    <= '0;
      mem_id_r       <= '0;
      entries_left_r <= '0;
      is_col_r       <= 1'b0;
      index_r        <= '0;
      emit_r         <= 1'b0;
      mop_r          <= '0;
    end else begin
      if (state_r == BOOT_CHECK) begin
        field_r     <= FIELD_MEM_ID;
        acc_r       <= '0;
        acc_count_r <= '0;
      end

      if (emit_r && i_mop_ready[mop_controller]) begin
        emit_r         <= 1'b0;
        entries_left_r <= entries_left_r - ENTRY_COUNT_W'(1);
        field_r        <= (entries_left_r == ENTRY_COUNT_W'(1)) ? FIELD_MEM_ID : FIELD_IS_COL;
      end

      if (consume) begin
        if (field_complete) begin
          acc_r       <= '0;
          acc_count_r <= '0;
          case (field_r)
            FIELD_MEM_ID: begin
              mem_id_r <= MEM_ID_W'(acc_next);
              field_r  <= FIELD_COUNT;
            end
            FIELD_COUNT: begin
              entries_left_r <= ENTRY_COUNT_W'(acc_next);
              field_r        <= (ENTRY_COUNT_W'(acc_next) == '0) ? FIELD_MEM_ID : FIELD_IS_COL;
            end
            FIELD_IS_COL: begin
              is_col_r <= acc_next[0];
              field_r  <= FIELD_INDEX;
            end
            FIELD_INDEX: begin
              index_r <= ENTRY_INDEX_W'(acc_next);
              field_r <= FIELD_RETIRED;
            end
            FIELD_RETIRED: begin
              if (acc_next[0]) begin
                emit_r <= 1'b1;
                mop_r  <= spare_mop(mem_id_r[COLLAR_ID_W-1:0], is_col_r, index_r, 1'b1, '0);
              end else begin
                field_r <= FIELD_TARGET;
              end
            end
            FIELD_TARGET: begin
              emit_r <= 1'b1;
              mop_r  <= spare_mop(mem_id_r[COLLAR_ID_W-1:0], is_col_r, index_r, 1'b0, acc_next);
            end
            default: field_r <= FIELD_MEM_ID;
          endcase
        end else begin
          acc_r       <= acc_next;
          acc_count_r <= acc_count_r + 4'd1;
        end
      end
    end
  end

  function automatic mop_t spare_mop(input logic [COLLAR_ID_W-1:0]   collar,
                                     input logic                     is_col,
                                     input logic [ENTRY_INDEX_W-1:0] index,
                                     input logic                     retired,
                                     input logic [ROW_TARGET_W-1:0]  target);
    mop_t           mop;
    set_spare_arg_t arg;
    arg          = '0;
    arg.origin   = ORIGIN_FUSE;
    arg.state    = retired ? SPARE_RETIRED : SPARE_USED;
    arg.index    = 3'(index);
    arg.is_col   = is_col;
    mop          = '0;
    mop.cmd      = MCMD_SET_SPARE;
    mop.collar   = collar;
    mop.addr     = is_col ? MEM_ADDR_W'(target[COL_TARGET_W-1:0]) : MEM_ADDR_W'(target);
    mop.arg      = 16'(arg);
    return mop;
  endfunction

  assign mop_controller = mem_id_r[MEM_ID_W-1:COLLAR_ID_W];

  always_comb begin
    o_mop_valid                 = '0;
    o_mop_valid[mop_controller] = emit_r;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_mop            = mop_r;
  assign o_cmd_valid      = (state_r == BOOT_LC_READ) || (state_r == BOOT_CRC_READ)
                            || (state_r == BOOT_DEC_READ)
                            || ((state_r == BOOT_HDR_READ) && (ptr_r < (FUSE_AW + 1)'(FUSE_WORDS)));
  // Addresses past the array are never requested
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FUSE_AW:0] cmd_addr_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign cmd_addr_unused  = cmd_addr_now;
  assign o_cmd_addr       = cmd_addr_now[FUSE_AW-1:0];
  assign o_busy           = (state_r != BOOT_IDLE) && (state_r != BOOT_DONE);
  assign o_done           = (state_r == BOOT_DONE);
  assign o_lc_valid       = lc_valid_r;
  assign o_lc_unlocked    = lc_unlocked_r;
  assign o_lc_consistent  = lc_consistent_r;
  assign o_crc_error      = crc_error_r;
  assign o_region_error   = region_error_r;
  assign o_blocks_found   = found_r;
  assign o_blocks_applied = applied_r;
  assign o_blocks_failed  = failed_r;
  assign o_blocks_void    = void_count_r;
  assign o_next_free      = ptr_r;

  // The address is formed in the same cycle as the request from the state's
  // own counters, so no request carries a stale address.
  always_comb begin
    cmd_addr_now = ptr_r;
    case (state_r)
      BOOT_LC_READ:  cmd_addr_now = (FUSE_AW + 1)'(LC_BASE) + (FUSE_AW + 1)'(lc_index_r);
      BOOT_HDR_READ: cmd_addr_now = ptr_r;
      BOOT_CRC_READ,
      BOOT_DEC_READ: cmd_addr_now = ptr_r + (FUSE_AW + 1)'(1) + word_index_r;
      default:       cmd_addr_now = ptr_r;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_emit_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (emit_r && !i_mop_ready[mop_controller]) |=> (emit_r && $stable(mop_r)));
  a_no_consume_during_emit : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit_r |-> !consume);
`endif

endmodule
