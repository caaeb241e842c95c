// wk_clock_gate: latch-based integrated clock gate, the only clock gate of the design.
// The enable (en_i or test_en_i) passes a latch that is transparent while clk_i is low and holds
// while clk_i is high, so clk_o is clk_i for whole cycles only and never glitches.
// Timing: raise en_i in the cycle before the first rising edge the gated logic needs; the value
// at that edge decides whether the next high phase of clk_i reaches clk_o.
// test_en_i forces the clock on for scan. This latch is the only intended latch in the design.
// No reset.
module wk_clock_gate (
    input  logic clk_i,      // free-running clock
    input  logic en_i,       // functional enable
    input  logic test_en_i,  // scan enable, forces the clock on
    output logic clk_o       // gated clock
);

  logic en_latched;

  always_latch begin
    if (!clk_i) en_latched = en_i | test_en_i;
  end

  assign clk_o = clk_i & en_latched;

endmodule
