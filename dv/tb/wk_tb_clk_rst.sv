// wk_tb_clk_rst: clocks and resets of the top-level testbench. The core clock has the
// nominal 2.5 ns period; the AXI clock period (1.5 to 3 times the core's, in picoseconds)
// and its phase are drawn from +seed, so the two clocks are asynchronous. Both resets are
// asserted at time zero; AXI reset is released first, the core reset a random number of
// cycles later (AXI reset is only ever asserted while the core reset is).
// +axi_period_ps=<even ps> fixes the AXI clock period (5000 for the integration spec's
// 200 MHz, for measurements). +reset_at=<core cycle> asserts both resets again under
// traffic, core first, and releases them as at start.
// Counts core cycles into wk_tb_pkg::core_cycle.
module wk_tb_clk_rst
  import wk_tb_pkg::*;
(
    output logic clk_core_o,
    output logic clk_axi_o,
    output logic rst_core_no,
    output logic rst_axi_no
);
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned CorePeriodPs = 2500;

  wk_rng rng;
  int unsigned axi_period_ps;
  int unsigned axi_phase_ps;
  longint unsigned reset_at;

  task automatic release_resets();
    repeat (rng.range(4, 12)) @(posedge clk_axi_o);
    #(rng.range(0, axi_period_ps));
    rst_axi_no = 1'b1;
    repeat (rng.range(2, 20)) @(posedge clk_core_o);
    #(rng.range(0, CorePeriodPs));
    rst_core_no = 1'b1;
  endtask

  initial begin
    longint unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    rng = new(seed, 0);
    if (!$value$plusargs("axi_period_ps=%d", axi_period_ps)) begin
      axi_period_ps = 2 * rng.range(CorePeriodPs * 3 / 4, CorePeriodPs * 3 / 2);
    end
    axi_phase_ps = rng.range(0, axi_period_ps - 1);
    $display("[clk] core %0d ps, AXI %0d ps (phase %0d ps), seed %0d", CorePeriodPs, axi_period_ps,
             axi_phase_ps, seed);
    clk_core_o  = 1'b0;
    clk_axi_o   = 1'b0;
    // Resets fall just after time zero so that every asynchronous reset sees an edge.
    rst_core_no = 1'b1;
    rst_axi_no  = 1'b1;
    #1;
    rst_core_no = 1'b0;
    rst_axi_no  = 1'b0;
  end

  initial begin
    #2;
    forever #(CorePeriodPs / 2) clk_core_o = ~clk_core_o;
  end

  initial begin
    #2;
    #(axi_phase_ps);
    forever #(axi_period_ps / 2) clk_axi_o = ~clk_axi_o;
  end

  always @(posedge clk_core_o) core_cycle <= core_cycle + 1;

  initial begin
    #3;
    release_resets();
    if (reset_at != 0) begin
      wait (core_cycle >= reset_at);
      #(rng.range(0, CorePeriodPs));
      $display("[clk] reset under traffic at core cycle %0d", core_cycle);
      rst_core_no = 1'b0;
      repeat (rng.range(1, 4)) @(posedge clk_core_o);
      rst_axi_no = 1'b0;
      repeat (rng.range(2, 6)) @(posedge clk_axi_o);
      release_resets();
    end
  end

endmodule
