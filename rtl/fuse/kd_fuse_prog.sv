// =============================================================================
// kd_fuse_prog.sv : repair block programming and lifecycle lock
// =============================================================================

module kd_fuse_prog
  import kd_pkg::*;
  import kd_fuse_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,

  // Commands, one at a time
  input  logic                                i_start_program,
  input  logic                                i_start_lc_lock,
  input  logic [FUSE_AW:0]                    i_next_free,

  // Macro port
  output logic                                o_cmd_valid,
  input  logic                                i_cmd_ready,
  output logic                                o_cmd_prog,
  output logic [FUSE_AW-1:0]                  o_cmd_addr,
  output logic [FUSE_BIT_W-1:0]               o_cmd_bit,
  input  logic                                i_rsp_valid,
  input  logic [DATA_W-1:0]                   i_rsp_data,

  // Read-back and commit over the March op buses
  output logic [NUM_MBIST-1:0]                o_mop_valid,
  input  logic [NUM_MBIST-1:0]                i_mop_ready,
  output mop_t                                o_mop,
  input  logic [NUM_MBIST-1:0]                i_rb_valid,
  input  logic [NUM_MBIST-1:0][DATA_W-1:0]    i_rb_data,

  // Results
  output logic                                o_busy,
  output logic                                o_done,
  output prog_code_e                          o_code,
  output logic [FUSE_AW:0]                    o_next_free,
  output logic [PAYLOAD_BITS_W-1:0]           o_payload_bits,
  output logic                                o_lc_valid,
  output logic                                o_lc_unlocked
);

  typedef enum logic [4:0] {
    PROG_IDLE,
    PROG_COUNT,
    PROG_HEADER,
    PROG_EMIT,
    PROG_PAD,
    PROG_CRC,
    PROG_VERIFY_READ,
    PROG_VERIFY_WAIT,
    PROG_VERIFY_SHIFT,
    PROG_VERIFY_CHECK,
    PROG_COMMIT,
    PROG_VOID,
    PROG_VOID_WRITE,
    PROG_VOID_READ,
    PROG_VOID_WAIT,
    PROG_LC_WRITE,
    PROG_LC_READ,
    PROG_LC_WAIT,
    PROG_FINISH
  } prog_state_e;

  // Collar walk: read six spare words of one collar, then act on them
  typedef enum logic [2:0] {
    WALK_REQUEST,
    WALK_WAIT,
    WALK_ACT,
    WALK_FIELD,
    WALK_COMMIT,
    WALK_NEXT
  } walk_state_e;

  localparam int unsigned SPARE_IDX_W = $clog2(SPARES_PER_MEM);
  localparam int unsigned WORD_CNT_W  = $clog2(DATA_W + 1);
  localparam int unsigned FIELD_W     = DATA_W;
  localparam int unsigned BITPOS_W    = FUSE_AW + FUSE_BIT_W + 1;

  // Header bits that raise BLOCK_MARKER to VOID_MARKER
  localparam logic [DATA_W-1:0] VOID_PULSES = {VOID_MARKER & ~BLOCK_MARKER, 24'd0};

  prog_state_e                          state_r;
  walk_state_e                          walk_r;
  prog_code_e                           code_r;
  logic                                 done_r;

  logic [1:0]                           ctrl_r;
  logic [COLLAR_ID_W-1:0]               collar_r;
  logic [SPARE_IDX_W-1:0]               spare_r;
  rb_spare_t [SPARES_PER_MEM-1:0]       spares_r;
  logic [SPARES_PER_MEM-1:0]            dirty_r;
  logic [7:0]                           rb_timer_r;
  logic                                 header_sent_r;

  logic [PAYLOAD_BITS_W-1:0]            total_bits_r;
  logic [7:0]                           records_r;
  logic [PAYLOAD_BITS_W-1:0]            emitted_r;
  logic [FUSE_AW:0]                     base_r;
  logic [FUSE_AW:0]                     words_r;
  logic [DATA_W-1:0]                    header_r;

  // Bit writer
  logic [FIELD_W-1:0]                   field_r;
  logic [WORD_CNT_W-1:0]                field_left_r;
  logic                                 field_crc_r;
  logic [BITPOS_W-1:0]                  bitpos_r;
  logic [DATA_W-1:0]                    crc_r;
  logic                                 step;

  // Verify and lifecycle read-back
  logic [FUSE_AW:0]                     verify_index_r;
  logic [DATA_W-1:0]                    verify_word_r;
  logic [WORD_CNT_W-1:0]                verify_left_r;
  logic [DATA_W-1:0]                    verify_crc_r;
  logic                                 verify_ok_r;
  logic [1:0]                           lc_index_r;
  logic                                 lc_equal_r;
  logic                                 lc_valid_r;
  logic                                 lc_unlocked_r;

  logic [FUSE_AW:0]                     next_free_r;

  // ---------------------------------------------------------------------------
  // Spare word helpers
  // ---------------------------------------------------------------------------
  function automatic logic spare_is_col(input logic [SPARE_IDX_W-1:0] s);
    return s >= SPARE_IDX_W'(MAX_SPARE_ROWS);
  endfunction

  function automatic logic [ENTRY_INDEX_W-1:0] spare_index(input logic [SPARE_IDX_W-1:0] s);
    return spare_is_col(s) ? ENTRY_INDEX_W'(s - SPARE_IDX_W'(MAX_SPARE_ROWS)) : ENTRY_INDEX_W'(s);
  endfunction

  function automatic logic [4:0] entry_width(input logic [SPARE_IDX_W-1:0] s,
                                             input spare_state_e          state);
    if (state == SPARE_RETIRED) begin
      return 5'(ENTRY_HDR_BITS);
    end
    return 5'(ENTRY_HDR_BITS) + (spare_is_col(s) ? 5'(COL_TARGET_W) : 5'(ROW_TARGET_W));
  endfunction

  function automatic logic [FIELD_W-1:0] entry_field(input logic [SPARE_IDX_W-1:0] s,
                                                     input spare_state_e          state,
                                                     input logic [MEM_ADDR_W-1:0] target);
    logic [FIELD_W-1:0] f;
    f      = '0;
    f[0]   = spare_is_col(s);
    f[2:1] = spare_index(s);
    f[3]   = (state == SPARE_RETIRED);
    f[ENTRY_HDR_BITS +: ROW_TARGET_W] = spare_is_col(s)
                                        ? ROW_TARGET_W'(target[COL_TARGET_W-1:0])
                                        : target;
    return f;
  endfunction

  // Record size of the collar whose spares are held
  logic [PAYLOAD_BITS_W-1:0] record_bits;
  logic [ENTRY_COUNT_W-1:0]  record_entries;
  always_comb begin
    record_bits    = PAYLOAD_BITS_W'(RECORD_HDR_BITS);
    record_entries = '0;
    for (int s = 0; s < SPARES_PER_MEM; s++) begin
      if (dirty_r[s]) begin
        record_bits    = record_bits
                         + PAYLOAD_BITS_W'(entry_width(SPARE_IDX_W'(s), spares_r[s].state));
        record_entries = record_entries + ENTRY_COUNT_W'(1);
      end
    end
  end

  // Next dirty spare at or after spare_r
  logic                   next_dirty_found;
  logic [SPARE_IDX_W-1:0] next_dirty;
  always_comb begin
    next_dirty_found = 1'b0;
    next_dirty       = '0;
    for (int s = SPARES_PER_MEM - 1; s >= 0; s--) begin
      if (dirty_r[s] && (SPARE_IDX_W'(s) >= spare_r)) begin
        next_dirty_found = 1'b1;
        next_dirty       = SPARE_IDX_W'(s);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bit writer: programs each 1 and folds header and payload into the CRC
  // ---------------------------------------------------------------------------
  logic writer_active;
  assign writer_active = (field_left_r != '0);
  assign step          = writer_active && (!field_r[0] || i_cmd_ready);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  rb_spare_t rb_word;
  assign rb_word = rb_spare_t'(i_rb_data[ctrl_r]);

  logic walk_last_collar;
  assign walk_last_collar = (ctrl_r == 2'(NUM_MBIST - 1))
                            && (collar_r == COLLAR_ID_W'(COLLARS_PER_MBIST - 1));

  block_hdr_t header_next;
  assign header_next = '{marker: BLOCK_MARKER, records: records_r, bits: total_bits_r};

  // The records field of the void header read back is for software
  /* verilator lint_off UNUSEDSIGNAL */
  block_hdr_t void_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       void_skips_block;
  assign void_header      = block_hdr_t'(i_rsp_data);
  assign void_skips_block = ((void_header.marker & BLOCK_MARKER) == BLOCK_MARKER)
                            && (void_header.bits == total_bits_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= PROG_IDLE;
      walk_r         <= WALK_REQUEST;
      code_r         <= PROG_OK;
      done_r         <= 1'b0;
      ctrl_r         <= '0;
      collar_r       <= '0;
      spare_r        <= '0;
      spares_r       <= '0;
      dirty_r        <= '0;
      rb_timer_r     <= '0;
      header_sent_r  <= 1'b0;
      total_bits_r   <= '0;
      records_r      <= '0;
      emitted_r      <= '0;
      base_r         <= '0;
      words_r        <= '0;
      header_r       <= '0;
      field_r        <= '0;
      field_left_r   <= '0;
      field_crc_r    <= 1'b0;
      bitpos_r       <= '0;
      crc_r          <= CRC_INIT;
      verify_index_r <= '0;
      verify_word_r  <= '0;
      verify_left_r  <= '0;
      verify_crc_r   <= CRC_INIT;
      verify_ok_r    <= 1'b0;
      lc_index_r     <= '0;
      lc_equal_r     <= 1'b0;
      lc_valid_r     <= 1'b0;
      lc_unlocked_r  <= 1'b0;
      next_free_r    <= (FUSE_AW + 1)'(REPAIR_BASE);
    end else begin
      done_r     <= 1'b0;
      lc_valid_r <= 1'b0;

      // Bit writer
      if (step) begin
        field_r      <= field_r >> 1;
        field_left_r <= field_left_r - WORD_CNT_W'(1);
        bitpos_r     <= bitpos_r + BITPOS_W'(1);
        if (field_crc_r) begin
          crc_r <= crc_bit(crc_r, field_r[0]);
        end
      end

      case (state_r)
        PROG_IDLE: begin
          if (i_start_program) begin
            state_r      <= PROG_COUNT;
            walk_r       <= WALK_REQUEST;
            ctrl_r       <= '0;
            collar_r     <= '0;
            spare_r      <= '0;
            total_bits_r <= '0;
            records_r    <= '0;
            emitted_r    <= '0;
            base_r       <= i_next_free;
            next_free_r  <= i_next_free;
          end else if (i_start_lc_lock) begin
            state_r      <= PROG_LC_WRITE;
            lc_index_r   <= '0;
            bitpos_r     <= BITPOS_W'(LC_BASE * DATA_W);
            field_r      <= LC_LOCKED;
            field_left_r <= WORD_CNT_W'(DATA_W);
            field_crc_r  <= 1'b0;
          end
        end

        // Collar walks: count, emit and commit share one loop
        PROG_COUNT,
        PROG_EMIT,
        PROG_COMMIT: begin
          case (walk_r)
            WALK_REQUEST: begin
              if (i_mop_ready[ctrl_r]) begin
                walk_r     <= WALK_WAIT;
                rb_timer_r <= '0;
              end
            end
            WALK_WAIT: begin
              rb_timer_r <= rb_timer_r + 8'd1;
              if (i_rb_valid[ctrl_r] || (rb_timer_r == 8'(RB_TIMEOUT))) begin
                spares_r[spare_r] <= i_rb_valid[ctrl_r] ? rb_word : '0;
                dirty_r[spare_r]  <= i_rb_valid[ctrl_r] && rb_word.dirty
                                     && (rb_word.state != SPARE_FREE);
                if (spare_r == SPARE_IDX_W'(SPARES_PER_MEM - 1)) begin
                  walk_r  <= WALK_ACT;
                  spare_r <= '0;
                end else begin
                  walk_r  <= WALK_REQUEST;
                  spare_r <= spare_r + SPARE_IDX_W'(1);
                end
              end
            end
            WALK_ACT: begin
              header_sent_r <= 1'b0;
              if (dirty_r == '0) begin
                walk_r <= WALK_NEXT;
              end else if (state_r == PROG_COUNT) begin
                total_bits_r <= total_bits_r + record_bits;
                records_r    <= records_r + 8'd1;
                walk_r       <= WALK_NEXT;
              end else if (state_r == PROG_EMIT) begin
                walk_r <= WALK_FIELD;
              end else begin
                walk_r <= WALK_COMMIT;
              end
            end
            WALK_FIELD: begin
              if (!writer_active) begin
                if (!header_sent_r) begin
                  header_sent_r <= 1'b1;
                  field_r       <= FIELD_W'({record_entries, ctrl_r, collar_r});
                  field_left_r  <= WORD_CNT_W'(RECORD_HDR_BITS);
                  field_crc_r   <= 1'b1;
                  emitted_r     <= emitted_r + PAYLOAD_BITS_W'(RECORD_HDR_BITS);
                end else if (next_dirty_found) begin
                  field_r      <= entry_field(next_dirty, spares_r[next_dirty].state,
                                              spares_r[next_dirty].target);
                  field_left_r <= WORD_CNT_W'(entry_width(next_dirty, spares_r[next_dirty].state));
                  field_crc_r  <= 1'b1;
                  emitted_r    <= emitted_r
                                  + PAYLOAD_BITS_W'(entry_width(next_dirty,
                                                                spares_r[next_dirty].state));
                  spare_r      <= next_dirty + SPARE_IDX_W'(1);
                end else begin
                  walk_r  <= WALK_NEXT;
                  spare_r <= '0;
                end
              end
            end
            WALK_COMMIT: begin
              if (!next_dirty_found) begin
                walk_r  <= WALK_NEXT;
                spare_r <= '0;
              end else if (i_mop_ready[ctrl_r]) begin
                spare_r <= next_dirty + SPARE_IDX_W'(1);
              end
            end
            WALK_NEXT: begin
              spare_r <= '0;
              dirty_r <= '0;
              if (walk_last_collar) begin
                ctrl_r   <= '0;
                collar_r <= '0;
                walk_r   <= WALK_REQUEST;
                if (state_r == PROG_COUNT) begin
                  words_r <= (FUSE_AW + 1)'((32'(total_bits_r) + 32'd31) >> 5);
                  if (total_bits_r == '0) begin
                    state_r <= PROG_FINISH;
                    code_r  <= PROG_NOTHING;
                  end else if ((32'(base_r) + 32'd2 + ((32'(total_bits_r) + 32'd31) >> 5))
                               > FUSE_WORDS) begin
                    state_r <= PROG_FINISH;
                    code_r  <= PROG_ERR_FULL;
                  end else begin
                    state_r      <= PROG_HEADER;
                    header_r     <= 32'(header_next);
                    bitpos_r     <= BITPOS_W'(base_r) << FUSE_BIT_W;
                    crc_r        <= CRC_INIT;
                    field_r      <= 32'(header_next);
                    field_left_r <= WORD_CNT_W'(DATA_W);
                    field_crc_r  <= 1'b1;
                  end
                end else if (state_r == PROG_EMIT) begin
                  state_r <= PROG_PAD;
                end else begin
                  state_r     <= PROG_FINISH;
                  code_r      <= PROG_OK;
                  next_free_r <= base_r + (FUSE_AW + 1)'(2) + words_r;
                end
              end else begin
                walk_r   <= WALK_REQUEST;
                collar_r <= collar_r + COLLAR_ID_W'(1);
                if (collar_r == COLLAR_ID_W'(COLLARS_PER_MBIST - 1)) begin
                  ctrl_r <= ctrl_r + 2'd1;
                end
              end
            end
            default: walk_r <= WALK_REQUEST;
          endcase

          // A collar that changed between the count and the emit walks would
          // overrun the length already written in the header.
          if ((state_r == PROG_EMIT) && (emitted_r > total_bits_r)) begin
            state_r      <= PROG_VOID;
            code_r       <= PROG_ERR_CHANGED;
            field_left_r <= '0;
          end
        end

        PROG_HEADER: begin
          if (!writer_active) begin
            state_r <= PROG_EMIT;
          end
        end

        // Zero fill to the word boundary, then the CRC word
        PROG_PAD: begin
          if (!writer_active) begin
            if (emitted_r != total_bits_r) begin
              state_r <= PROG_VOID;
              code_r  <= PROG_ERR_CHANGED;
            end else if (bitpos_r[FUSE_BIT_W-1:0] != '0) begin
              field_r      <= '0;
              field_left_r <= WORD_CNT_W'(DATA_W) - WORD_CNT_W'(bitpos_r[FUSE_BIT_W-1:0]);
              field_crc_r  <= 1'b1;
            end else begin
              state_r      <= PROG_CRC;
              field_r      <= ~crc_r;
              field_left_r <= WORD_CNT_W'(DATA_W);
              field_crc_r  <= 1'b0;
            end
          end
        end
        PROG_CRC: begin
          if (!writer_active) begin
            state_r        <= PROG_VERIFY_READ;
            verify_index_r <= '0;
            verify_crc_r   <= CRC_INIT;
            verify_ok_r    <= 1'b1;
          end
        end

        // Read the block back and check header and CRC
        PROG_VERIFY_READ: begin
          if (i_cmd_ready) begin
            state_r <= PROG_VERIFY_WAIT;
          end
        end
        PROG_VERIFY_WAIT: begin
          if (i_rsp_valid) begin
            verify_word_r <= i_rsp_data;
            verify_left_r <= WORD_CNT_W'(DATA_W);
            if ((verify_index_r == '0) && (i_rsp_data != header_r)) begin
              verify_ok_r <= 1'b0;
            end
            state_r <= (verify_index_r == words_r + (FUSE_AW + 1)'(1)) ? PROG_VERIFY_CHECK
                                                                      : PROG_VERIFY_SHIFT;
          end
        end
        PROG_VERIFY_SHIFT: begin
          verify_crc_r  <= crc_bit(verify_crc_r, verify_word_r[0]);
          verify_word_r <= verify_word_r >> 1;
          verify_left_r <= verify_left_r - WORD_CNT_W'(1);
          if (verify_left_r == WORD_CNT_W'(1)) begin
            state_r        <= PROG_VERIFY_READ;
            verify_index_r <= verify_index_r + (FUSE_AW + 1)'(1);
          end
        end
        PROG_VERIFY_CHECK: begin
          if (!verify_ok_r || (verify_word_r != ~verify_crc_r) || (verify_word_r != ~crc_r)) begin
            state_r <= PROG_VOID;
            code_r  <= PROG_ERR_VERIFY;
          end else begin
            state_r  <= PROG_COMMIT;
            walk_r   <= WALK_REQUEST;
            ctrl_r   <= '0;
            collar_r <= '0;
            spare_r  <= '0;
          end
        end

        // Void the abandoned block, then read its header back
        PROG_VOID: begin
          if (!writer_active) begin
            state_r      <= PROG_VOID_WRITE;
            bitpos_r     <= BITPOS_W'(base_r) << FUSE_BIT_W;
            field_r      <= VOID_PULSES;
            field_left_r <= WORD_CNT_W'(DATA_W);
            field_crc_r  <= 1'b0;
          end
        end
        PROG_VOID_WRITE: begin
          if (!writer_active) begin
            state_r <= PROG_VOID_READ;
          end
        end
        PROG_VOID_READ: begin
          if (i_cmd_ready) begin
            state_r <= PROG_VOID_WAIT;
          end
        end
        PROG_VOID_WAIT: begin
          // The next block goes where the boot will look for it. A marker or
          // length that did not read back as written would send the boot
          // elsewhere, so the region is closed until the next boot.
          if (i_rsp_valid) begin
            state_r <= PROG_FINISH;
            if (void_skips_block) begin
              next_free_r <= base_r + (FUSE_AW + 1)'(2) + words_r;
            end else begin
              next_free_r <= (FUSE_AW + 1)'(FUSE_WORDS);
            end
          end
        end

        // Lifecycle lock: burn every copy, then read them back
        PROG_LC_WRITE: begin
          if (!writer_active) begin
            if (lc_index_r == 2'(LIFECYCLE_COPIES - 1)) begin
              state_r    <= PROG_LC_READ;
              lc_index_r <= '0;
              lc_equal_r <= 1'b1;
            end else begin
              lc_index_r   <= lc_index_r + 2'd1;
              field_r      <= LC_LOCKED;
              field_left_r <= WORD_CNT_W'(DATA_W);
            end
          end
        end
        PROG_LC_READ: begin
          if (i_cmd_ready) begin
            state_r <= PROG_LC_WAIT;
          end
        end
        PROG_LC_WAIT: begin
          if (i_rsp_valid) begin
            if (i_rsp_data != LC_BLANK) begin
              lc_equal_r <= 1'b0;
            end
            if (lc_index_r == 2'(LIFECYCLE_COPIES - 1)) begin
              state_r       <= PROG_FINISH;
              code_r        <= PROG_OK;
              lc_valid_r    <= 1'b1;
              lc_unlocked_r <= lc_equal_r && (i_rsp_data == LC_BLANK);
            end else begin
              state_r    <= PROG_LC_READ;
              lc_index_r <= lc_index_r + 2'd1;
            end
          end
        end

        PROG_FINISH: begin
          state_r <= PROG_IDLE;
          done_r  <= 1'b1;
        end

        default: state_r <= PROG_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Macro port and op-bus requests
  // ---------------------------------------------------------------------------
  logic verify_read;
  logic void_read;
  logic lc_read;
  assign verify_read = (state_r == PROG_VERIFY_READ);
  assign void_read   = (state_r == PROG_VOID_READ);
  assign lc_read     = (state_r == PROG_LC_READ);

  always_comb begin
    o_cmd_valid = 1'b0;
    o_cmd_prog  = 1'b0;
    o_cmd_addr  = bitpos_r[FUSE_BIT_W +: FUSE_AW];
    o_cmd_bit   = bitpos_r[FUSE_BIT_W-1:0];
    if (writer_active && field_r[0]) begin
      o_cmd_valid = 1'b1;
      o_cmd_prog  = 1'b1;
    end else if (verify_read) begin
      o_cmd_valid = 1'b1;
      o_cmd_addr  = FUSE_AW'(base_r + verify_index_r);
    end else if (void_read) begin
      o_cmd_valid = 1'b1;
      o_cmd_addr  = FUSE_AW'(base_r);
    end else if (lc_read) begin
      o_cmd_valid = 1'b1;
      o_cmd_addr  = FUSE_AW'(LC_BASE) + FUSE_AW'(lc_index_r);
    end
  end

  logic walking;
  assign walking = (state_r == PROG_COUNT) || (state_r == PROG_EMIT) || (state_r == PROG_COMMIT);

  always_comb begin
    set_spare_arg_t arg;
    o_mop_valid = '0;
    o_mop       = '0;
    o_mop.collar = collar_r;
    arg         = '0;
    if (walking && (walk_r == WALK_REQUEST)) begin
      o_mop_valid[ctrl_r] = 1'b1;
      o_mop.cmd           = MCMD_READBACK;
      o_mop.arg           = 16'(RB_SPARE_ROW0) + 16'(spare_r);
    end else if (walking && (walk_r == WALK_COMMIT) && next_dirty_found) begin
      arg.origin          = ORIGIN_FUSE;
      arg.state           = spares_r[next_dirty].state;
      arg.index           = 3'(spare_index(next_dirty));
      arg.is_col          = spare_is_col(next_dirty);
      o_mop_valid[ctrl_r] = 1'b1;
      o_mop.cmd           = MCMD_SET_SPARE;
      o_mop.addr          = spares_r[next_dirty].target;
      o_mop.arg           = 16'(arg);
    end
  end

  assign o_busy         = (state_r != PROG_IDLE);
  assign o_done         = done_r;
  assign o_code         = code_r;
  assign o_next_free    = next_free_r;
  assign o_payload_bits = total_bits_r;
  assign o_lc_valid     = lc_valid_r;
  assign o_lc_unlocked  = lc_unlocked_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_command : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_start_program && i_start_lc_lock));
  a_stay_in_block : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_cmd_valid && o_cmd_prog && (state_r != PROG_LC_WRITE))
      |-> ((32'(o_cmd_addr) >= 32'(base_r))
           && (32'(o_cmd_addr) < 32'(base_r) + 32'd2 + 32'(words_r))));
`endif

endmodule
