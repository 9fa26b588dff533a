// =============================================================================
// kd_scan_phase_mon.sv : phase boundary trace of a quadrant scan run
// =============================================================================

`timescale 1ns / 1ps

module kd_scan_phase_mon
  import kd_pkg::*;
#(
  parameter int unsigned GAP = 4
) (
  input logic                    i_clk,
  input logic                    i_rst_n,
  input longint unsigned         i_cycle,
  input logic [NUM_ROUTERS-1:0]  i_net_valid,
  input logic [NUM_ROUTERS-1:0]  i_net_ready,
  input flit_t [NUM_ROUTERS-1:0] i_net_flit,
  input logic [NUM_EPS-1:0]      i_ep_valid,
  input logic [NUM_EPS-1:0]      i_ep_ready,
  input flit_t [NUM_EPS-1:0]     i_ep_flit,
  input logic [NUM_EPS-1:0]      i_shift_en,
  input logic [NUM_EPS-1:0]      i_cap_en,
  input logic [NUM_EPS-1:0]      i_ring_valid,
  input logic [NUM_EPS-1:0]      i_ring_ready,
  input flit_t [NUM_EPS-1:0]     i_ring_flit,
  input logic                    i_hub_ring_valid,
  input logic                    i_hub_ring_ready,
  input flit_t                   i_hub_ring_flit,
  input logic                    i_psel,
  input logic                    i_penable,
  input logic                    i_pready,
  input logic                    i_pwrite,
  input logic [15:0]             i_paddr,
  input logic [31:0]             i_pwdata,
  input logic [31:0]             i_prdata,
  input logic                    i_arvalid,
  input logic                    i_arready,
  input logic                    i_rvalid,
  input logic                    i_rready
);

  // Endpoints traced at the core pins and the input port
  localparam int unsigned TRACED [2] = '{0, NUM_EPS - 1};

  bit on = 1'b0;
  initial on = $test$plusargs("phases");

  function automatic string hdr_text(input logic [31:0] word);
    pkt_hdr_t h;
    h = pkt_hdr_t'(word);
    return $sformatf("%s length %0d", h.ptype.name(), h.length);
  endfunction

  // ===========================================================================
  // Root link 0
  // ===========================================================================
  bit          root_open = 1'b0;
  int unsigned root_flits = 0;
  always @(negedge i_clk) begin
    if (on && i_rst_n && i_net_valid[0] && i_net_ready[0]) begin
      if (!root_open) begin
        $display("PHASE %0d root first flit %s", i_cycle, hdr_text(i_net_flit[0].data));
        root_open  = 1'b1;
        root_flits = 0;
      end
      root_flits++;
      if (i_net_flit[0].last || i_net_flit[0].abort) begin
        $display("PHASE %0d root last flit, %0d flits", i_cycle, root_flits);
        root_open = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Traced endpoints: input port, shifts, captures, own answers
  // ===========================================================================
  for (genvar t = 0; t < 2; t++) begin : g_trace
    localparam int unsigned E = TRACED[t];
    bit              in_open = 1'b0;
    bit              ring_open = 1'b0;
    bit              shifting = 1'b0;
    longint unsigned shift_first = 0;
    longint unsigned shift_last = 0;
    longint unsigned shifts = 0;
    longint unsigned short_gaps = 0;
    always @(negedge i_clk) begin
      resp_hdr_t rh;
      if (on && i_rst_n) begin
        if (i_ep_valid[E] && i_ep_ready[E]) begin
          if (!in_open) begin
            $display("PHASE %0d ep%0d first flit %s", i_cycle, E, hdr_text(i_ep_flit[E].data));
          end
          in_open = !(i_ep_flit[E].last || i_ep_flit[E].abort);
          if (!in_open) $display("PHASE %0d ep%0d last flit", i_cycle, E);
        end

        // A gap of GAP cycles or more ends a shift run
        if (i_shift_en[E]) begin
          if (!shifting) begin
            shifting    = 1'b1;
            shift_first = i_cycle;
            shifts      = 0;
            short_gaps  = 0;
          end else if (i_cycle - shift_last > 1) begin
            short_gaps += i_cycle - shift_last - 1;
          end
          shift_last = i_cycle;
          shifts++;
        end else if (shifting && i_cycle - shift_last >= GAP) begin
          $display("PHASE %0d ep%0d shifts %0d to %0d: %0d shifts, %0d idle cycles inside",
                   shift_last, E, shift_first, shift_last, shifts, short_gaps);
          shifting = 1'b0;
        end
        if (i_cap_en[E]) $display("PHASE %0d ep%0d capture enable", i_cycle, E);

        if (i_ring_valid[E] && i_ring_ready[E]) begin
          rh = resp_hdr_t'(i_ring_flit[E].data);
          if (!ring_open && rh.ptype == PKT_RESP && rh.ep_id == EP_ID_W'(E)) begin
            $display("PHASE %0d ep%0d own answer leaves", i_cycle, E);
          end
          ring_open = !(i_ring_flit[E].last || i_ring_flit[E].abort);
        end
      end
    end
  end

  // ===========================================================================
  // Answers at the hub's ring input
  // ===========================================================================
  bit          sink_open = 1'b0;
  int unsigned sink_flits = 0;
  always @(negedge i_clk) begin
    resp_hdr_t rh;
    if (on && i_rst_n && i_hub_ring_valid && i_hub_ring_ready) begin
      if (!sink_open) begin
        rh = resp_hdr_t'(i_hub_ring_flit.data);
        $display("PHASE %0d sink answer of ep%0d first flit", i_cycle, rh.ep_id);
        sink_open  = 1'b1;
        sink_flits = 0;
      end
      sink_flits++;
      if (i_hub_ring_flit.last || i_hub_ring_flit.abort) begin
        $display("PHASE %0d sink answer last flit, %0d flits", i_cycle, sink_flits);
        sink_open = 1'b0;
      end
    end
  end

  // ===========================================================================
  // APB transfers and AXI bursts
  // ===========================================================================
  longint unsigned apb_setup = 0;
  longint unsigned ar_count = 0;
  longint unsigned r_count = 0;
  always @(negedge i_clk) begin
    if (on) begin
      if (i_psel && !i_penable) apb_setup = i_cycle;
      if (i_psel && i_penable && i_pready) begin
        $display("PHASE %0d apb %s 0x%04h data 0x%08h setup %0d", i_cycle,
                 i_pwrite ? "write" : "read", i_paddr, i_pwrite ? i_pwdata : i_prdata,
                 apb_setup);
      end
      if (i_arvalid && i_arready) begin
        if (ar_count == 0) $display("PHASE %0d axi first AR", i_cycle);
        ar_count++;
      end
      if (i_rvalid && i_rready) r_count++;
    end
  end

  final if (on) $display("PHASE end %0d AR handshakes, %0d R beats", ar_count, r_count);

endmodule
