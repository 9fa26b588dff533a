// =============================================================================
// kd_fuse_port.sv : eFuse macro access sequencer
// =============================================================================

module kd_fuse_port
  import kd_pkg::*;
  import kd_fuse_pkg::T_RECOVER_DEFAULT;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,

  // Timing in i_clk cycles
  input  logic [7:0]                i_t_read,
  input  logic [15:0]               i_t_pulse,
  input  logic [15:0]               i_t_recover,

  // Command: read a word or program one bit
  input  logic                      i_cmd_valid,
  output logic                      o_cmd_ready,
  input  logic                      i_cmd_prog,
  input  logic [FUSE_AW-1:0]        i_cmd_addr,
  input  logic [FUSE_BIT_W-1:0]     i_cmd_bit,

  // Read answer, one pulse per read
  output logic                      o_rsp_valid,
  output logic [DATA_W-1:0]         o_rsp_data,

  // Macro pins
  output logic [FUSE_AW-1:0]        o_fuse_addr,
  output logic [FUSE_BIT_W-1:0]     o_fuse_bit,
  output logic                      o_fuse_read,
  output logic                      o_fuse_prog,
  input  logic [DATA_W-1:0]         i_fuse_rdata
);

  typedef enum logic [2:0] {
    PORT_IDLE,
    PORT_READ,
    PORT_GAP,
    PORT_PULSE,
    PORT_RECOVER
  } port_state_e;

  port_state_e              state_r;
  logic [15:0]              count_r;
  logic [FUSE_AW-1:0]       addr_r;
  logic [FUSE_BIT_W-1:0]    bit_r;
  logic                     rsp_valid_r;
  logic [DATA_W-1:0]        rsp_data_r;

  assign o_cmd_ready = (state_r == PORT_IDLE);
  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp_data  = rsp_data_r;
  assign o_fuse_addr = addr_r;
  assign o_fuse_bit  = bit_r;

  // The strobes are gated by the reset, whose assertion is asynchronous,
  // because the state is random until the first clock edge in reset and a
  // program strobe then would blow a fuse at power-up
  assign o_fuse_read = (state_r == PORT_READ) && i_rst_n;
  assign o_fuse_prog = (state_r == PORT_PULSE) && i_rst_n;

  // Address and bit stay stable while read or program is high. A reset may
  // have cut a pulse, so it loads the full default recovery before the
  // boot's first read, not i_t_recover, which still holds the value from
  // before the reset at the first edge.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= PORT_RECOVER;
      count_r     <= T_RECOVER_DEFAULT;
      addr_r      <= '0;
      bit_r       <= '0;
      rsp_valid_r <= 1'b0;
      rsp_data_r  <= '0;
    end else begin
      rsp_valid_r <= 1'b0;
      case (state_r)
        PORT_IDLE: begin
          if (i_cmd_valid) begin
            addr_r <= i_cmd_addr;
            bit_r  <= i_cmd_bit;
            if (i_cmd_prog) begin
              state_r <= PORT_PULSE;
              count_r <= (i_t_pulse == '0) ? 16'd1 : i_t_pulse;
            end else begin
              state_r <= PORT_READ;
              count_r <= (i_t_read == '0) ? 16'd1 : {8'd0, i_t_read};
            end
          end
        end
        PORT_READ: begin
          if (count_r == 16'd1) begin
            state_r     <= PORT_GAP;
            rsp_valid_r <= 1'b1;
            rsp_data_r  <= i_fuse_rdata;
          end else begin
            count_r <= count_r - 16'd1;
          end
        end
        PORT_GAP: begin
          state_r <= PORT_IDLE;
        end
        PORT_PULSE: begin
          if (count_r == 16'd1) begin
            state_r <= PORT_RECOVER;
            count_r <= (i_t_recover == '0) ? 16'd1 : i_t_recover;
          end else begin
            count_r <= count_r - 16'd1;
          end
        end
        PORT_RECOVER: begin
          if (count_r == 16'd1) begin
            state_r <= PORT_IDLE;
          end else begin
            count_r <= count_r - 16'd1;
          end
        end
        default: state_r <= PORT_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_read_prog_exclusive : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_fuse_read && o_fuse_prog));
  a_addr_stable_read : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_fuse_read && $past(o_fuse_read)) |-> $stable(o_fuse_addr));
  a_addr_stable_prog : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_fuse_prog && $past(o_fuse_prog)) |-> ($stable(o_fuse_addr) && $stable(o_fuse_bit)));

  // Idle cycles with the reset high before the first strobe after a reset
  logic [15:0] idle_after_reset_r;
  logic        after_reset_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_after_reset_r <= '0;
      after_reset_r      <= 1'b1;
    end else if (o_fuse_read || o_fuse_prog) begin
      after_reset_r <= 1'b0;
    end else if (idle_after_reset_r != '1) begin
      idle_after_reset_r <= idle_after_reset_r + 16'd1;
    end
  end

  a_recover_after_reset : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (after_reset_r && (o_fuse_read || o_fuse_prog)) |-> (idle_after_reset_r >= T_RECOVER_DEFAULT));
`endif

endmodule
