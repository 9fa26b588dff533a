// =============================================================================
// tb_hub_router_sink.sv : router input model with registered random ready
// =============================================================================

module tb_hub_router_sink
  import kd_pkg::*;
(
  input  logic   clk,
  input  logic   rst_n,
  input  int     ready_pct,
  input  logic   valid,
  output logic   ready,
  input  flit_t  flit
);

  flit_t   got[$];
  int      errors;
  logic    held_r;
  flit_t   held_flit_r;
  longint  cycle;
  longint  first_cycle;
  longint  last_cycle;
  int      payload;
  int      pos;

  initial begin
    errors = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      got.delete();
      ready       <= 1'b0;
      held_r      <= 1'b0;
      cycle       <= 0;
      first_cycle = -1;
      last_cycle  = -1;
      payload     = 0;
      pos         = 0;
    end else begin
      cycle <= cycle + 1;
      // A presented flit stays until taken
      if (held_r && (!valid || flit != held_flit_r)) begin
        $error("router link: flit changed or withdrawn before it was taken");
        errors++;
      end
      held_r      <= valid && !ready;
      held_flit_r <= flit;
      if (valid && ready) begin
        got.push_back(flit);
        if (first_cycle < 0) begin
          first_cycle = cycle;
        end
        last_cycle = cycle;
        if (pos >= 2 && !flit.abort) begin
          payload++;
        end
        pos = flit.last ? 0 : pos + 1;
      end
      ready <= ($urandom_range(99) < ready_pct);
    end
  end

endmodule
