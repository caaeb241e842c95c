// wk_sync_sva: checker for wk_sync, bound to every instance.
// Outside reset, q_o is d_i as sampled STAGES edges before.
module wk_sync_sva #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [WIDTH-1:0] d_i,
    input logic [WIDTH-1:0] q_o
);

  int unsigned edges_since_reset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) edges_since_reset <= 0;
    else if (edges_since_reset < STAGES) edges_since_reset <= edges_since_reset + 1;
  end

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   edges_since_reset >= STAGES |-> q_o == $past(
      d_i, STAGES
  ));

endmodule
