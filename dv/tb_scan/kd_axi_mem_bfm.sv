// =============================================================================
// kd_axi_mem_bfm.sv : AXI4 read-only memory with random latency
// =============================================================================

module kd_axi_mem_bfm (
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  logic                              i_arvalid,
  output logic                              o_arready,
  input  logic [kd_pkg::AXI_ID_W-1:0]       i_arid,
  input  logic [kd_pkg::AXI_ADDR_W-1:0]     i_araddr,
  input  logic [7:0]                        i_arlen,
  input  logic [2:0]                        i_arsize,
  input  logic [1:0]                        i_arburst,
  input  logic [3:0]                        i_arcache,
  input  logic [2:0]                        i_arprot,
  output logic                              o_rvalid,
  input  logic                              i_rready,
  output logic [kd_pkg::AXI_ID_W-1:0]       o_rid,
  output logic [kd_pkg::AXI_DATA_W-1:0]     o_rdata,
  output logic [1:0]                        o_rresp,
  output logic                              o_rlast
);

  import kd_pkg::*;

  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam logic [1:0]  RESP_SLVERR = 2'b10;

  // ---------------------------------------------------------------------------
  // Per-test knobs
  // ---------------------------------------------------------------------------
  int unsigned lat_mean     = 20;
  int unsigned lat_spread   = 0;
  int unsigned arready_pct  = 100;
  int unsigned rvalid_pct   = 100;
  bit          err_armed    = 1'b0;
  logic [AXI_ADDR_W-1:0] err_addr = '0;
  logic [1:0]  err_resp     = RESP_SLVERR;

  // ---------------------------------------------------------------------------
  // Memory, 128-bit beats keyed by beat address
  // ---------------------------------------------------------------------------
  logic [AXI_DATA_W-1:0] mem [longint unsigned];

  function automatic void write_word(input logic [AXI_ADDR_W-1:0] addr,
                                     input logic [DATA_W-1:0] data);
    longint unsigned beat = longint'(addr) / BEAT_BYTES;
    logic [AXI_DATA_W-1:0] b;
    b = mem.exists(beat) ? mem[beat] : '0;
    b[32 * addr[3:2] +: 32] = data;
    mem[beat] = b;
  endfunction

  function automatic void clear_mem();
    mem.delete();
  endfunction

  function automatic void arm_error(input logic [AXI_ADDR_W-1:0] addr);
    err_addr  = addr & ~AXI_ADDR_W'(BEAT_BYTES - 1);
    err_armed = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Statistics and checks
  // ---------------------------------------------------------------------------
  int unsigned     errors          = 0;
  int unsigned     bursts          = 0;
  longint unsigned beats           = 0;
  int unsigned     max_outstanding = 0;
  int unsigned     errors_injected = 0;
  logic [AXI_ADDR_W-1:0] injected_addr;

  function automatic void proto_error(input string msg);
    errors++;
    if (errors <= 10) $display("ERROR axi_mem: %s at %0t", msg, $time);
  endfunction

  // ---------------------------------------------------------------------------
  // Address channel and burst queue
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    longint unsigned       ready_at;
  } burst_t;

  burst_t          queue [$];
  longint unsigned cycle       = 0;
  int unsigned     beat_index  = 0;
  bit              ar_wait     = 1'b0;
  logic [AXI_ADDR_W-1:0] ar_addr_q;
  logic [7:0]      ar_len_q;

  function automatic int unsigned latency();
    int lo = int'(lat_mean) - int'(lat_spread);
    if (lo < 1) lo = 1;
    return lo + ($urandom % (lat_mean + lat_spread - lo + 1));
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_data(input logic [AXI_ADDR_W-1:0] addr);
    longint unsigned b = longint'(addr) / BEAT_BYTES;
    return mem.exists(b) ? mem[b] : {4{32'hBAD0_0000 | 32'(b[15:0])}};
  endfunction

  initial begin
    o_arready = 1'b0;
    o_rvalid  = 1'b0;
    o_rid     = '0;
    o_rdata   = '0;
    o_rresp   = '0;
    o_rlast   = 1'b0;
  end

  always @(posedge i_clk) begin
    burst_t          b;
    int unsigned     outstanding;
    logic [AXI_ADDR_W-1:0] beat_addr;
    cycle++;
    if (!i_rst_n) begin
      queue.delete();
      beat_index = 0;
      ar_wait    = 1'b0;
      o_arready <= 1'b0;
      o_rvalid  <= 1'b0;
      o_rlast   <= 1'b0;
    end else begin
      // Address stability while waiting for ARREADY
      if (ar_wait && i_arvalid && (i_araddr != ar_addr_q || i_arlen != ar_len_q)) begin
        proto_error("AR changed before ARREADY");
      end
      if (ar_wait && !i_arvalid) proto_error("ARVALID dropped before ARREADY");
      ar_wait   = i_arvalid && !o_arready;
      ar_addr_q = i_araddr;
      ar_len_q  = i_arlen;

      if (i_arvalid && o_arready) begin
        if (i_arburst != AXI_BURST_INCR) proto_error($sformatf("ARBURST %0d", i_arburst));
        if (i_arsize != 3'b100) proto_error($sformatf("ARSIZE %0d", i_arsize));
        if (i_arlen > 8'd15) proto_error($sformatf("ARLEN %0d", i_arlen));
        if (i_araddr[3:0] != 0) proto_error($sformatf("ARADDR 0x%0h not aligned", i_araddr));
        if (i_arid != '0) proto_error($sformatf("ARID %0d", i_arid));
        if (i_arcache != 4'b0010) proto_error($sformatf("ARCACHE 0x%0h", i_arcache));
        if (i_arprot != 3'b000) proto_error($sformatf("ARPROT 0x%0h", i_arprot));
        if ((int'(i_araddr[11:0]) + (int'(i_arlen) + 1) * BEAT_BYTES) > 4096) begin
          proto_error($sformatf("burst at 0x%0h of %0d beats crosses 4 KB", i_araddr,
                                i_arlen + 1));
        end
        b.addr     = i_araddr;
        b.beats    = int'(i_arlen) + 1;
        b.ready_at = cycle + latency();
        queue.push_back(b);
        bursts++;
      end
      // A burst counts from ARVALID until its RLAST beat
      outstanding = queue.size() + ((i_arvalid && !o_arready) ? 1 : 0);
      if (outstanding > max_outstanding) max_outstanding = outstanding;
      if (outstanding > AXI_MAX_OUTSTANDING) begin
        proto_error($sformatf("%0d bursts outstanding", outstanding));
      end
      o_arready <= ($urandom % 100) < arready_pct;

      // Read data channel
      if (o_rvalid && !i_rready) proto_error("RREADY low at a beat");
      if (o_rvalid && i_rready) begin
        beats++;
        beat_index++;
        if (beat_index == queue[0].beats) begin
          void'(queue.pop_front());
          beat_index = 0;
        end
      end
      if (!o_rvalid || i_rready) begin
        if (queue.size() != 0 && cycle >= queue[0].ready_at && ($urandom % 100) < rvalid_pct)
        begin
          beat_addr = queue[0].addr + AXI_ADDR_W'(beat_index * BEAT_BYTES);
          o_rvalid <= 1'b1;
          o_rid    <= '0;
          o_rdata  <= beat_data(beat_addr);
          o_rlast  <= (beat_index + 1 == queue[0].beats);
          if (err_armed && beat_addr == err_addr) begin
            o_rresp <= err_resp;
            err_armed = 1'b0;
            errors_injected++;
            injected_addr = beat_addr;
          end else begin
            o_rresp <= AXI_RESP_OKAY;
          end
        end else begin
          o_rvalid <= 1'b0;
          o_rlast  <= 1'b0;
        end
      end
    end
  end

endmodule
