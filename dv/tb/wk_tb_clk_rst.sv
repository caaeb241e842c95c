// wk_tb_clk_rst: clocks and resets of the top-level testbench. The core clock has the
// nominal 2.5 ns period; the AXI clock period (1.5 to 3 times the core's, in picoseconds)
// and its phase are drawn from +seed, so the two clocks are asynchronous. The resets are
// asserted at time zero; AXI reset is released first, the core and Debug Module resets a
// random number of cycles later (AXI reset is only ever asserted while the core reset is).
// +axi_period_ps=<even ps> fixes the AXI clock period (5000 for the integration spec's
// 200 MHz, for measurements). +reset_at=<core cycle> asserts all three resets again under
// traffic, core first, and releases them as at start.
// Core reset alone (rst_axi_no and rst_dm_no stay high): +core_reset_at=<core cycle> asserts it
// at the first core edge from that cycle on with at least two AXI transactions outstanding
// (axi_outstanding_i); +core_reset_sba_r=<d> asserts it d core edges after the first AXI R
// handshake of the Debug Module's system bus read ID (sba_r_i). It is held low for
// +core_reset_hold=<core cycles>, else for 5 to 34 drawn from the seed.
// Core and AXI resets together (rst_dm_no stays high): +bus_reset_sba_r=<d> (read) or
// +bus_reset_sba_w=<d> (write) asserts rst_core_no and rst_axi_no at once d core edges after
// the first AXI AR handshake of the Debug Module's system bus read ID (sba_ar_i) or AW
// handshake of its write ID (sba_aw_i), holds both for +core_reset_hold core cycles (as
// above) and releases them at once, each instant between two core edges.
// Counts core cycles into wk_tb_pkg::core_cycle.
module wk_tb_clk_rst
  import wk_tb_pkg::*;
(
    output logic        clk_core_o,
    output logic        clk_axi_o,
    output logic        rst_core_no,
    output logic        rst_axi_no,
    output logic        rst_dm_no,          // Debug Module reset
    input  int unsigned axi_outstanding_i,  // AXI transactions accepted and not answered
    input  logic        sba_r_i,            // R handshake of the system bus read ID (AXI clock)
    input  logic        sba_ar_i,           // AR handshake of the system bus read ID (AXI clock)
    input  logic        sba_aw_i            // AW handshake of the system bus write ID (AXI clock)
);
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned CorePeriodPs = 2500;
  localparam int unsigned CoreHoldMin = 5;
  localparam int unsigned CoreHoldMax = 34;

  wk_rng rng;
  wk_rng core_rng;  // the core-only reset: its own stream, so other runs keep their timing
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
    rst_dm_no   = 1'b1;
  endtask

  // The core reset alone, asserted between two core edges and held for hold core cycles.
  task automatic core_reset_pulse(int unsigned hold, string why);
    #(core_rng.range(1, CorePeriodPs - 1));
    $display("[clk] core reset alone at core cycle %0d for %0d core cycles (%s)", core_cycle, hold,
             why);
    rst_core_no = 1'b0;
    repeat (hold) @(posedge clk_core_o);
    #(core_rng.range(1, CorePeriodPs - 1));
    rst_core_no = 1'b1;
  endtask

  // The core and AXI resets together, asserted between two core edges and held for hold core
  // cycles; the Debug Module reset stays high.
  task automatic bus_reset_pulse(int unsigned hold, string why);
    #(core_rng.range(1, CorePeriodPs - 1));
    $display("[clk] core and AXI reset at core cycle %0d for %0d core cycles (%s)", core_cycle,
             hold, why);
    rst_core_no = 1'b0;
    rst_axi_no  = 1'b0;
    repeat (hold) @(posedge clk_core_o);
    #(core_rng.range(1, CorePeriodPs - 1));
    rst_core_no = 1'b1;
    rst_axi_no  = 1'b1;
  endtask

  initial begin
    longint unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    rng = new(seed, 0);
    core_rng = new(seed, 1);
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
    rst_dm_no   = 1'b1;
    #1;
    rst_core_no = 1'b0;
    rst_axi_no  = 1'b0;
    rst_dm_no   = 1'b0;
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
      rst_dm_no   = 1'b0;
      repeat (rng.range(1, 4)) @(posedge clk_core_o);
      rst_axi_no = 1'b0;
      repeat (rng.range(2, 6)) @(posedge clk_axi_o);
      release_resets();
    end
  end

  // Core reset alone under traffic, or after the system bus read's R beat; core and AXI
  // reset after the system bus read's AR or write's AW handshake
  initial begin
    longint unsigned core_reset_at;
    int unsigned sba_delay;
    int unsigned bus_delay;
    int unsigned hold;
    bit at_cycle;
    bit at_sba;
    bit at_bus_r;
    bit at_bus_w;
    at_cycle = $value$plusargs("core_reset_at=%d", core_reset_at);
    at_sba   = $value$plusargs("core_reset_sba_r=%d", sba_delay);
    at_bus_r = $value$plusargs("bus_reset_sba_r=%d", bus_delay);
    at_bus_w = !at_bus_r && $value$plusargs("bus_reset_sba_w=%d", bus_delay);
    if (!$value$plusargs("core_reset_hold=%d", hold)) begin
      hold = core_rng.range(CoreHoldMin, CoreHoldMax);
    end
    #3;
    wait (rst_core_no === 1'b1);
    if (at_cycle) begin
      wait (core_cycle >= core_reset_at);
      do @(posedge clk_core_o); while (axi_outstanding_i < 2);
      core_reset_pulse(hold, $sformatf("%0d AXI transactions outstanding", axi_outstanding_i));
    end else if (at_sba) begin
      @(posedge clk_axi_o iff sba_r_i);
      repeat (sba_delay) @(posedge clk_core_o);
      core_reset_pulse(hold, $sformatf(
                       "%0d core edges after the system bus read's R beat", sba_delay));
    end else if (at_bus_r) begin
      @(posedge clk_axi_o iff sba_ar_i);
      repeat (bus_delay) @(posedge clk_core_o);
      bus_reset_pulse(hold, $sformatf(
                      "%0d core edges after the system bus read's AR handshake", bus_delay));
    end else if (at_bus_w) begin
      @(posedge clk_axi_o iff sba_aw_i);
      repeat (bus_delay) @(posedge clk_core_o);
      bus_reset_pulse(hold, $sformatf(
                      "%0d core edges after the system bus write's AW handshake", bus_delay));
    end
  end

endmodule
