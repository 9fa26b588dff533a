// =============================================================================
// kd_ra_bitlist.sv : first four set bits and saturated count
// =============================================================================

module kd_ra_bitlist
  import kd_ra_pkg::*;
#(
  parameter int unsigned WIDTH = 72,
  parameter int unsigned IDX_W = 8
) (
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  logic                               i_flush,

  input  logic                               i_valid,
  input  logic [WIDTH-1:0]                   i_bits,

  output logic                               o_valid,
  output logic [RA_CNT_W-1:0]                o_count,
  output logic [RA_LIST_K-1:0][IDX_W-1:0]    o_idx
);

  localparam int unsigned NUM_NIBBLES = (WIDTH + RA_LEAF_W - 1) / RA_LEAF_W;
  localparam int unsigned LEVELS      = (NUM_NIBBLES > 1) ? $clog2(NUM_NIBBLES) : 0;
  localparam int unsigned NUM_LEAVES  = 1 << LEVELS;
  localparam int unsigned PAD_W       = NUM_LEAVES * RA_LEAF_W;
  localparam int unsigned SPLIT       = LEVELS / 2;
  localparam int unsigned MID_NODES   = NUM_LEAVES >> SPLIT;

  typedef struct packed {
    logic [RA_CNT_W-1:0]                count;
    logic [RA_LIST_K-1:0][IDX_W-1:0]    idx;
  } node_t;

  // ===========================================================================
  // Tree helpers
  // ===========================================================================
  function automatic node_t merge_nodes(input node_t low, input node_t high);
    /* verilator no_inline_task */
    node_t                 result;
    logic [RA_CNT_W:0]     sum;
    int unsigned           take_low;
    result   = '0;
    sum      = {1'b0, low.count} + {1'b0, high.count};
    result.count = (sum > (RA_CNT_W + 1)'(RA_CNT_MANY)) ? RA_CNT_W'(RA_CNT_MANY)
                                                         : sum[RA_CNT_W-1:0];
    take_low = (int'(low.count) > RA_LIST_K) ? RA_LIST_K : int'(low.count);
    for (int unsigned k = 0; k < RA_LIST_K; k++) begin
      if (k < take_low) begin
        result.idx[k] = low.idx[k];
      end else begin
        result.idx[k] = high.idx[k-take_low];
      end
    end
    return result;
  endfunction

  function automatic node_t make_leaf(input logic [RA_LEAF_W-1:0] nibble,
                                      input int unsigned base);
    /* verilator no_inline_task */
    node_t       result;
    int unsigned filled;
    result = '0;
    filled = 0;
    for (int unsigned b = 0; b < RA_LEAF_W; b++) begin
      if (nibble[b]) begin
        result.idx[filled] = IDX_W'(base + b);
        filled++;
      end
    end
    result.count = RA_CNT_W'(filled);
    return result;
  endfunction

  // ===========================================================================
  // Stage 1: leaves and lower levels
  // ===========================================================================
  logic [PAD_W-1:0]  padded;
  node_t             lower [LEVELS+1][NUM_LEAVES];
  node_t [MID_NODES-1:0] mid_nxt;
  node_t [MID_NODES-1:0] mid_r;
  logic              mid_valid_r;

  assign padded = PAD_W'(i_bits);

  always_comb begin
    for (int unsigned l = 0; l <= LEVELS; l++) begin
      for (int unsigned n = 0; n < NUM_LEAVES; n++) begin
        lower[l][n] = '0;
      end
    end
    for (int unsigned n = 0; n < NUM_LEAVES; n++) begin
      lower[0][n] = make_leaf(padded[n*RA_LEAF_W +: RA_LEAF_W], n * RA_LEAF_W);
    end
    for (int unsigned l = 1; l <= SPLIT; l++) begin
      for (int unsigned n = 0; n < (NUM_LEAVES >> l); n++) begin
        lower[l][n] = merge_nodes(lower[l-1][2*n], lower[l-1][2*n+1]);
      end
    end
    for (int unsigned n = 0; n < MID_NODES; n++) begin
      mid_nxt[n] = lower[SPLIT][n];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mid_valid_r <= 1'b0;
      mid_r       <= '0;
    end else begin
      mid_valid_r <= i_valid && !i_flush;
      mid_r       <= mid_nxt;
    end
  end

  // ===========================================================================
  // Stage 2: upper levels
  // ===========================================================================
  node_t upper [LEVELS+1][MID_NODES];
  node_t root_r;
  logic  root_valid_r;

  always_comb begin
    for (int unsigned l = 0; l <= LEVELS; l++) begin
      for (int unsigned n = 0; n < MID_NODES; n++) begin
        upper[l][n] = '0;
      end
    end
    for (int unsigned n = 0; n < MID_NODES; n++) begin
      upper[SPLIT][n] = mid_r[n];
    end
    for (int unsigned l = SPLIT + 1; l <= LEVELS; l++) begin
      for (int unsigned n = 0; n < (NUM_LEAVES >> l); n++) begin
        upper[l][n] = merge_nodes(upper[l-1][2*n], upper[l-1][2*n+1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      root_valid_r <= 1'b0;
      root_r       <= '0;
    end else begin
      root_valid_r <= mid_valid_r && !i_flush;
      root_r       <= upper[LEVELS][0];
    end
  end

  assign o_valid = root_valid_r;
  assign o_count = root_r.count;
  assign o_idx   = root_r.idx;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_count_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (o_count <= RA_CNT_W'(RA_CNT_MANY)));

  // Listed bits in increasing order
  a_list_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && (o_count >= RA_CNT_W'(2))) |-> (o_idx[0] < o_idx[1]));
`endif

endmodule
