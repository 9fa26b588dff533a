// =============================================================================
// kd_sync_responder.sv : answers sync outputs after a programmable delay
// =============================================================================

module kd_sync_responder #(
  parameter int unsigned NUM = kd_pkg::NUM_SYNC
) (
  input  logic           i_clk,
  input  logic [NUM-1:0] i_sync_out,
  output logic [NUM-1:0] o_sync_in
);

  // Per pin: answer after delay cycles, or never (the pin keeps its level)
  int unsigned     delay  [NUM];
  bit              never  [NUM];
  logic [NUM-1:0]  level  = '0;
  int unsigned     count  [NUM];
  longint unsigned edges  [NUM];

  initial begin
    for (int p = 0; p < NUM; p++) begin
      delay[p] = 10;
      never[p] = 1'b0;
      count[p] = 0;
      edges[p] = 0;
    end
  end

  task automatic configure(input int unsigned pin, input int unsigned cycles,
                           input bit stay_silent);
    delay[pin] = cycles;
    never[pin] = stay_silent;
  endtask

  // Forces a level now, whatever the mode
  task automatic force_level(input int unsigned pin, input logic value);
    level[pin] <= value;
  endtask

  always @(posedge i_clk) begin
    for (int p = 0; p < NUM; p++) begin
      if (never[p] || i_sync_out[p] === level[p]) begin
        count[p] = 0;
      end else if (count[p] + 1 >= delay[p]) begin
        level[p] <= i_sync_out[p];
        edges[p]++;
        count[p] = 0;
      end else begin
        count[p]++;
      end
    end
  end

  assign o_sync_in = level;

endmodule
