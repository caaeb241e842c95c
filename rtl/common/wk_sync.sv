// wk_sync: flop synchronizer, STAGES flops per bit in the destination clock.
// Latency: q_o follows d_i after STAGES rising edges of clk_i.
// Each bit is synchronized independently: a multi-bit d_i must change at most one bit at a time
// (Gray code) or stay stable for longer than STAGES destination cycles.
// Reset: asynchronous, loads RESET_VALUE into every stage.
module wk_sync #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,   // destination clock
    input  logic             rst_ni,  // asynchronous reset, active low (destination domain)
    input  logic [WIDTH-1:0] d_i,     // asynchronous input
    output logic [WIDTH-1:0] q_o      // synchronized output
);

  if (WIDTH < 1) begin : g_bad_width
    $error("wk_sync: WIDTH must be at least 1");
  end
  if (STAGES < 2) begin : g_bad_stages
    $error("wk_sync: STAGES must be at least 2");
  end

  logic [STAGES-1:0][WIDTH-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sync_q <= {STAGES{RESET_VALUE}};
    else sync_q <= {sync_q[STAGES-2:0], d_i};
  end

  assign q_o = sync_q[STAGES-1];

endmodule
