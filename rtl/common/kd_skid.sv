// =============================================================================
// kd_skid.sv : two-entry skid buffer registering valid, ready and data
// =============================================================================

module kd_skid #(
  parameter int unsigned WIDTH = 32
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_flush,

  input  logic             i_valid,
  output logic             o_ready,
  input  logic [WIDTH-1:0] i_data,

  output logic             o_valid,
  input  logic             i_ready,
  output logic [WIDTH-1:0] o_data
);

  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;

  // Ready depends only on the skid slot, so it is a flop output
  assign o_ready = !skid_valid_r;
  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else if (i_flush) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (!out_valid_r || i_ready) begin
        out_valid_r  <= skid_valid_r || i_valid;
        skid_valid_r <= 1'b0;
      end else if (i_valid && o_ready) begin
        skid_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!out_valid_r || i_ready) begin
      out_data_r <= skid_valid_r ? skid_data_r : i_data;
    end
    if (i_valid && o_ready && out_valid_r && !i_ready) begin
      skid_data_r <= i_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_out_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_valid && !i_ready) |=> (o_valid && $stable(o_data)));

  // The skid slot fills only behind a stalled output and empties first
  a_skid_behind_out : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    skid_valid_r |-> out_valid_r);
  a_skid_takes_word : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_valid && o_ready && o_valid && !i_ready)
      |=> (skid_valid_r && (skid_data_r == $past(i_data))));
  a_skid_next : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_valid && i_ready && skid_valid_r) |=> (o_valid && (o_data == $past(skid_data_r))));
`endif

endmodule
