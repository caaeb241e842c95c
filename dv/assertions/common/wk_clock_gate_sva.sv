// wk_clock_gate_sva: checker for wk_clock_gate, bound to every instance (deferred immediate
// assertion, as the checked signal is itself a clock). A model of the specified behaviour, an
// enable captured while clk_i is low, predicts clk_o at all times: no glitch, whole cycles only.
module wk_clock_gate_sva (
    input logic clk_i,
    input logic en_i,
    input logic test_en_i,
    input logic clk_o
);

  logic en_model;

  always_latch begin
    if (!clk_i) en_model = en_i | test_en_i;
  end

  always_comb begin
    a_gated_clock : assert final (clk_o == (clk_i & en_model));
  end

endmodule
