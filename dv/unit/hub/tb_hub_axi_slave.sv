// =============================================================================
// tb_hub_axi_slave.sv : AXI4 read slave with random latency and errors
// =============================================================================

module tb_hub_axi_slave
  import kd_pkg::*;
  import tb_hub_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,

  // Behaviour, changed by the test between phases
  input  int                     lat_mean,
  input  int                     lat_spread,
  input  int                     arready_pct,
  input  int                     rvalid_pct,
  input  logic                   err_en,
  input  logic [AXI_ADDR_W-1:0]  err_addr,

  input  logic                   arvalid,
  output logic                   arready,
  input  logic [AXI_ID_W-1:0]    arid,
  input  logic [AXI_ADDR_W-1:0]  araddr,
  input  logic [7:0]             arlen,
  input  logic [2:0]             arsize,
  input  logic [1:0]             arburst,
  output logic                   rvalid,
  input  logic                   rready,
  output logic [AXI_ID_W-1:0]    rid,
  output logic [AXI_DATA_W-1:0]  rdata,
  output logic [1:0]             rresp,
  output logic                   rlast
);

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
    longint                due;
  } burst_t;

  burst_t                q[$];
  longint                cycle;
  int                    outstanding;
  int                    beat;
  int                    errors;
  int                    max_outstanding;
  int                    bursts;
  int                    error_beats;
  logic                  ar_held_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [7:0]            ar_len_r;

  function automatic logic [AXI_DATA_W-1:0] beat_data(input logic [AXI_ADDR_W-1:0] a);
    logic [AXI_DATA_W-1:0] d;
    for (int w = 0; w < 4; w++) begin
      d[32*w +: 32] = mem_word(a + AXI_ADDR_W'(4 * w));
    end
    return d;
  endfunction

  initial begin
    errors          = 0;
    max_outstanding = 0;
    bursts          = 0;
    error_beats     = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q.delete();
      cycle       <= 0;
      outstanding = 0;
      beat        = 0;
      arready     <= 1'b0;
      rvalid      <= 1'b0;
      rdata       <= '0;
      rresp       <= 2'b00;
      rlast       <= 1'b0;
      ar_held_r   <= 1'b0;
    end else begin
      cycle <= cycle + 1;

      // An offered address stays until taken
      if (ar_held_r && (!arvalid || araddr != ar_addr_r || arlen != ar_len_r)) begin
        $error("AXI: address withdrawn or changed before ARREADY");
        errors++;
      end
      ar_held_r <= arvalid && !arready;
      ar_addr_r <= araddr;
      ar_len_r  <= arlen;

      // Read address channel and burst rules
      if (arvalid && arready) begin
        int lat;
        if (arlen > 8'd15) begin
          $error("AXI: ARLEN %0d above 15", arlen);
          errors++;
        end
        if (arsize != 3'b100 || arburst != 2'b01 || arid != '0) begin
          $error("AXI: size %0d burst %0d id %0d", arsize, arburst, arid);
          errors++;
        end
        if (araddr[3:0] != 4'h0) begin
          $error("AXI: address %h not 16-byte aligned", araddr);
          errors++;
        end
        if ((int'(araddr[11:0]) + 16 * (int'(arlen) + 1)) > 4096) begin
          $error("AXI: burst at %h of %0d beats crosses 4 KB", araddr, arlen + 1);
          errors++;
        end
        if (outstanding >= 16) begin
          $error("AXI: more than 16 bursts outstanding");
          errors++;
        end
        lat = lat_mean;
        if (lat_spread > 0) begin
          lat = lat_mean - lat_spread + int'($urandom_range(2 * lat_spread));
        end
        if (lat < 1) begin
          lat = 1;
        end
        q.push_back('{addr: araddr, beats: int'(arlen) + 1, due: cycle + longint'(lat)});
        outstanding++;
        bursts++;
        if (outstanding > max_outstanding) begin
          max_outstanding = outstanding;
        end
      end
      arready <= ($urandom_range(99) < arready_pct);

      // RREADY must be high in every cycle out of reset
      if (!rready && cycle > 0) begin
        $error("AXI: RREADY low");
        errors++;
      end

      // Read data channel, in order
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        if (rlast) begin
          void'(q.pop_front());
          outstanding--;
          beat = 0;
        end else begin
          beat++;
        end
      end
      if ((!rvalid || rready) && q.size() != 0) begin
        if (q[0].due <= cycle && $urandom_range(99) < rvalid_pct) begin
          logic [AXI_ADDR_W-1:0] a;
          a = q[0].addr + AXI_ADDR_W'(16 * beat);
          rvalid <= 1'b1;
          rdata  <= beat_data(a);
          rresp  <= (err_en && a == err_addr) ? 2'b10 : 2'b00;
          if (err_en && a == err_addr) begin
            error_beats++;
          end
          rlast  <= (beat == q[0].beats - 1);
        end
      end
    end
  end

  assign rid = '0;

endmodule
