// =============================================================================
// kd_fuse_port_formal.sv : eFuse macro timing harness across resets
// =============================================================================

module kd_fuse_port_formal
  import kd_pkg::*;
  import kd_fuse_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic [7:0]             i_t_read,
  input  logic [15:0]            i_t_pulse,
  input  logic [15:0]            i_t_recover,
  input  logic                   i_cmd_valid,
  input  logic                   i_cmd_prog,
  input  logic [FUSE_AW-1:0]     i_cmd_addr,
  input  logic [FUSE_BIT_W-1:0]  i_cmd_bit,
  input  logic [DATA_W-1:0]      i_fuse_rdata
);

  logic                   cmd_ready;
  logic                   rsp_valid;
  logic [DATA_W-1:0]      rsp_data;
  logic [FUSE_AW-1:0]     fuse_addr;
  logic [FUSE_BIT_W-1:0]  fuse_bit;
  logic                   fuse_read;
  logic                   fuse_prog;

  kd_fuse_port u_dut (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_t_read     (i_t_read),
    .i_t_pulse    (i_t_pulse),
    .i_t_recover  (i_t_recover),
    .i_cmd_valid  (i_cmd_valid),
    .o_cmd_ready  (cmd_ready),
    .i_cmd_prog   (i_cmd_prog),
    .i_cmd_addr   (i_cmd_addr),
    .i_cmd_bit    (i_cmd_bit),
    .o_rsp_valid  (rsp_valid),
    .o_rsp_data   (rsp_data),
    .o_fuse_addr  (fuse_addr),
    .o_fuse_bit   (fuse_bit),
    .o_fuse_read  (fuse_read),
    .o_fuse_prog  (fuse_prog),
    .i_fuse_rdata (i_fuse_rdata)
  );

  // ===========================================================================
  // Macro side monitor
  // ===========================================================================
  logic                   cmd_take;
  logic                   read_start;
  logic                   prog_start;
  logic                   read_end;
  logic                   prog_end;
  logic [15:0]            read_length;
  logic [15:0]            pulse_length;
  logic [15:0]            owed;

  logic                   read_last_r;
  logic                   prog_last_r;
  logic [FUSE_AW-1:0]     addr_last_r;
  logic [FUSE_BIT_W-1:0]  bit_last_r;
  logic                   pending_r;
  logic                   pending_prog_r;
  logic [FUSE_AW-1:0]     pending_addr_r;
  logic [FUSE_BIT_W-1:0]  pending_bit_r;
  logic [15:0]            pending_length_r;
  logic [15:0]            strobe_left_r;
  logic [15:0]            recover_r;
  logic [15:0]            owed_r;

  assign cmd_take     = i_cmd_valid && cmd_ready;
  assign read_start   = fuse_read && !read_last_r;
  assign prog_start   = fuse_prog && !prog_last_r;
  assign read_length  = (i_t_read == '0) ? 16'd1 : {8'd0, i_t_read};
  assign pulse_length = (i_t_pulse == '0) ? 16'd1 : i_t_pulse;

  // A strobe that falls with the reset high ended normally
  assign read_end = read_last_r && !fuse_read && i_rst_n;
  assign prog_end = prog_last_r && !fuse_prog && i_rst_n;

  // Idle cycles still owed before a strobe may rise, counting this one
  always_comb begin
    if (prog_end) begin
      owed = recover_r;
    end else if (read_end) begin
      owed = 16'd1;
    end else begin
      owed = owed_r;
    end
  end

  // Cycles in reset do not count towards the recovery, which restarts at
  // its default length once the reset is released
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_last_r   <= 1'b0;
      prog_last_r   <= 1'b0;
      pending_r     <= 1'b0;
      strobe_left_r <= '0;
      owed_r        <= T_RECOVER_DEFAULT;
    end else begin
      read_last_r <= fuse_read;
      prog_last_r <= fuse_prog;

      if (cmd_take) begin
        pending_r        <= 1'b1;
        pending_prog_r   <= i_cmd_prog;
        pending_addr_r   <= i_cmd_addr;
        pending_bit_r    <= i_cmd_bit;
        pending_length_r <= i_cmd_prog ? pulse_length : read_length;
      end else if (read_start || prog_start) begin
        pending_r <= 1'b0;
      end

      if (read_start || prog_start) begin
        strobe_left_r <= pending_length_r - 16'd1;
      end else if (fuse_read || fuse_prog) begin
        strobe_left_r <= strobe_left_r - 16'd1;
      end

      if (fuse_prog) begin
        recover_r <= (i_t_recover == '0) ? 16'd1 : i_t_recover;
      end

      if (fuse_read || fuse_prog || (owed == '0)) begin
        owed_r <= '0;
      end else begin
        owed_r <= owed - 16'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    addr_last_r <= fuse_addr;
    bit_last_r  <= fuse_bit;
  end

  // ===========================================================================
  // Port state
  // ===========================================================================
  localparam logic [2:0] STATE_IDLE    = 3'd0;
  localparam logic [2:0] STATE_READ    = 3'd1;
  localparam logic [2:0] STATE_GAP     = 3'd2;
  localparam logic [2:0] STATE_PULSE   = 3'd3;
  localparam logic [2:0] STATE_RECOVER = 3'd4;

  logic [2:0]  state;
  logic [15:0] count;

  assign state = u_dut.state_r;
  assign count = u_dut.count_r;

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

`ifdef FORMAL
  // ===========================================================================
  // Environment
  // ===========================================================================
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!init_r) begin
      assert (!(fuse_read && fuse_prog));
      if (!i_rst_n) begin
        assert (!fuse_read && !fuse_prog);
      end

      // Stable address and bit
      if (fuse_read && read_last_r) begin
        assert (fuse_addr == addr_last_r);
      end
      if (fuse_prog && prog_last_r) begin
        assert (fuse_addr == addr_last_r);
        assert (fuse_bit == bit_last_r);
      end

      // Idle cycles and recovery before a strobe
      if (read_start || prog_start) begin
        assert (owed == '0);
      end

      // Strobe of the taken command
      if (read_start) begin
        assert (pending_r && !pending_prog_r);
        assert (fuse_addr == pending_addr_r);
      end
      if (prog_start) begin
        assert (pending_r && pending_prog_r);
        assert (fuse_addr == pending_addr_r);
        assert (fuse_bit == pending_bit_r);
      end

      // Strobe length, unless a reset cuts it
      if ((fuse_read && read_last_r) || (fuse_prog && prog_last_r)) begin
        assert (strobe_left_r != '0);
      end
      if (read_end || prog_end) begin
        assert (strobe_left_r == '0);
      end
    end
  end

  // Inductive strengthening. The port's state names are local to it, so
  // its states are compared by code.
  always_comb begin
    if (!init_r) begin
      assert (state <= STATE_RECOVER);
      if (state != STATE_RECOVER) begin
        assert (owed_r == '0);
      end
      if (state != STATE_READ && state != STATE_GAP) begin
        assert (!read_last_r);
      end
      if (state != STATE_PULSE && state != STATE_RECOVER) begin
        assert (!prog_last_r);
      end

      case (state)
        STATE_IDLE: begin
          assert (!pending_r);
        end
        STATE_READ: begin
          assert (count != '0);
          assert (!prog_last_r);
          if (read_last_r) begin
            assert (!pending_r);
            assert (strobe_left_r == count);
            assert (addr_last_r == fuse_addr);
          end else begin
            assert (pending_r && !pending_prog_r);
            assert (pending_length_r == count);
            assert (pending_addr_r == fuse_addr);
          end
        end
        STATE_GAP: begin
          assert (read_last_r);
          assert (!pending_r);
          assert (strobe_left_r == '0);
        end
        STATE_PULSE: begin
          assert (count != '0);
          if (prog_last_r) begin
            assert (!pending_r);
            assert (strobe_left_r == count);
            assert (addr_last_r == fuse_addr);
            assert (bit_last_r == fuse_bit);
          end else begin
            assert (pending_r && pending_prog_r);
            assert (pending_length_r == count);
            assert (pending_addr_r == fuse_addr);
            assert (pending_bit_r == fuse_bit);
          end
        end
        STATE_RECOVER: begin
          assert (count != '0);
          assert (!pending_r);
          if (prog_last_r) begin
            assert (strobe_left_r == '0);
            assert (recover_r == count);
          end else begin
            assert (owed_r == count);
          end
        end
        default: ;
      endcase
    end
  end
`endif

endmodule
