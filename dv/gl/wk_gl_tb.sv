// wk_gl_tb: gate-level testbench of the synthesized wk_core netlist (make gl-test, make
// gl-xcheck). The netlist runs with the ASAP7 cell models and the RAM macros' simulation models
// (rtl/common/asap7); no monitor is bound into it. Clocks: core 2.5 ns, AXI 5 ns; both resets
// are held for RstCycles core cycles and released together. Memory: wk_gl_axi_mem from
// 0x8000_0000, loaded with the program (+hex=<file>).
// Test mode (default): the program's exit word is a store to tohost (+tohost=<hex address>),
// which stays in the D-cache; every +qch_period core cycles the testbench makes a Q-Channel
// quiesce request, whose acceptance means the core has cleaned the D-cache and drained AXI,
// reads tohost from the memory and releases the request. tohost 1 passes, (code << 1 | 1) fails
// with code; +max_cycles core cycles without an exit word fail. A denial, a request unanswered
// within QchTimeout core cycles, or a bus-error interrupt fails.
// X-check mode (+xcheck): from XSettle core cycles after the reset release until
// +xcheck_cycles core cycles later, every control output of the core (AXI valid and ready, the
// Q-Channel outputs, the bus-error interrupt) must be 0 or 1 at every core and AXI edge, and an
// AXI address channel's payload must be known while its valid is high; the first X fails.
// Prints "[gl] TEST PASSED" or "[gl] TEST FAILED: <reason>" (exit status non-zero).
`timescale 1ps / 1ps
module wk_gl_tb;

  localparam int unsigned IdW = 4;
  localparam int unsigned AddrW = 56;
  localparam int unsigned DataW = 128;
  localparam int unsigned CorePs = 2500;
  localparam int unsigned AxiPs = 5000;
  localparam int unsigned RstCycles = 16;
  // The core-clock reset generators release at the 4th or 5th edge, then the first unit edges.
  localparam int unsigned XSettle = 7;
  localparam int unsigned QchTimeout = 20000;

  logic clk_core = 1'b0;
  logic clk_axi = 1'b0;
  logic rst_n = 1'b0;
  logic qreq_n = 1'b1;
  logic qaccept_n;
  logic qdeny;
  logic qactive;
  logic bus_error_irq;
  // AXI
  logic [IdW-1:0] awid;
  logic [AddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic awready;
  logic [DataW-1:0] wdata;
  logic [DataW/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [IdW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [IdW-1:0] arid;
  logic [AddrW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic arready;
  logic [IdW-1:0] rid;
  logic [DataW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  always #(CorePs / 2) clk_core = ~clk_core;
  always #(AxiPs / 2) clk_axi = ~clk_axi;

  wk_core u_core (
      .clk_core_i     (clk_core),
      .rst_core_ni    (rst_n),
      .clk_axi_i      (clk_axi),
      .rst_axi_ni     (rst_n),
      .test_en_i      (1'b0),
      .hart_id_i      (64'd0),
      .boot_addr_i    (56'h00_0000_8000_0000),
      .irq_m_ext_i    (1'b0),
      .irq_s_ext_i    (1'b0),
      .irq_m_timer_i  (1'b0),
      .irq_m_soft_i   (1'b0),
      .time_i         (64'd0),
      .bus_error_irq_o(bus_error_irq),
      .qreq_ni        (qreq_n),
      .qaccept_no     (qaccept_n),
      .qdeny_o        (qdeny),
      .qactive_o      (qactive),
      .tck_i          (1'b0),
      .tms_i          (1'b1),
      .tdi_i          (1'b0),
      .trst_ni        (1'b0),
      .tdo_o          (),
      .tdo_en_o       (),
      .rst_dm_ni      (rst_n),
      .ndmreset_o     (),
      .dmactive_o     (),
      .stoptime_o     (),
      .m_axi_awid     (awid),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (awlen),
      .m_axi_awsize   (awsize),
      .m_axi_awburst  (awburst),
      .m_axi_awlock   (awlock),
      .m_axi_awcache  (awcache),
      .m_axi_awprot   (awprot),
      .m_axi_awqos    (awqos),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (awready),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (wstrb),
      .m_axi_wlast    (wlast),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (wready),
      .m_axi_bid      (bid),
      .m_axi_bresp    (bresp),
      .m_axi_bvalid   (bvalid),
      .m_axi_bready   (bready),
      .m_axi_arid     (arid),
      .m_axi_araddr   (araddr),
      .m_axi_arlen    (arlen),
      .m_axi_arsize   (arsize),
      .m_axi_arburst  (arburst),
      .m_axi_arlock   (arlock),
      .m_axi_arcache  (arcache),
      .m_axi_arprot   (arprot),
      .m_axi_arqos    (arqos),
      .m_axi_arvalid  (arvalid),
      .m_axi_arready  (arready),
      .m_axi_rid      (rid),
      .m_axi_rdata    (rdata),
      .m_axi_rresp    (rresp),
      .m_axi_rlast    (rlast),
      .m_axi_rvalid   (rvalid),
      .m_axi_rready   (rready)
  );

  wk_gl_axi_mem #(
      .IdW  (IdW),
      .AddrW(AddrW),
      .DataW(DataW)
  ) u_mem (
      .clk_i        (clk_axi),
      .rst_ni       (rst_n),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready)
  );

  // ---------------------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------------------
  longint unsigned cycle = 0;
  always @(posedge clk_core) cycle <= cycle + 1;

  task automatic finish_test(input bit pass, input string reason);
    if (pass) begin
      $display("[gl] TEST PASSED (%0d core cycles)", cycle);
      $finish;
    end else begin
      $display("[gl] TEST FAILED: %s (at core cycle %0d)", reason, cycle);
      $fatal(1, "[gl] TEST FAILED: %s", reason);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // X check: control outputs known from XSettle core cycles after the reset release
  // ---------------------------------------------------------------------------------------
  bit xcheck_on = 1'b0;

  function automatic string x_outputs();
    string s;
    s = "";
    if ($isunknown(awvalid)) s = {s, " m_axi_awvalid"};
    if ($isunknown(wvalid)) s = {s, " m_axi_wvalid"};
    if ($isunknown(bready)) s = {s, " m_axi_bready"};
    if ($isunknown(arvalid)) s = {s, " m_axi_arvalid"};
    if ($isunknown(rready)) s = {s, " m_axi_rready"};
    if ($isunknown(qaccept_n)) s = {s, " qaccept_no"};
    if ($isunknown(qdeny)) s = {s, " qdeny_o"};
    if ($isunknown(qactive)) s = {s, " qactive_o"};
    if ($isunknown(bus_error_irq)) s = {s, " bus_error_irq_o"};
    if (arvalid === 1'b1 && $isunknown(
            {arid, araddr, arlen, arsize, arburst, arcache, arprot}
        )) begin
      s = {s, " m_axi_ar* payload"};
    end
    if (awvalid === 1'b1 && $isunknown(
            {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
        )) begin
      s = {s, " m_axi_aw* payload"};
    end
    if (wvalid === 1'b1 && $isunknown({wstrb, wlast})) s = {s, " m_axi_wstrb/wlast"};
    return s;
  endfunction

  always @(posedge clk_core or posedge clk_axi) begin
    string bad;
    if (xcheck_on) begin
      bad = x_outputs();
      if (bad != "") finish_test(1'b0, {"unknown control output:", bad});
    end
  end

  // ---------------------------------------------------------------------------------------
  // Quiesce and the exit word
  // ---------------------------------------------------------------------------------------
  task automatic wait_core(input int unsigned n);
    repeat (n) @(posedge clk_core);
  endtask

  // One quiesce request; on acceptance the exit word is read from memory (0: still running).
  task automatic quiesce_read(input logic [AddrW-1:0] tohost, output logic [63:0] word);
    int unsigned n;
    logic [DataW-1:0] line;
    word = '0;
    qreq_n <= 1'b0;
    n = 0;
    while (qaccept_n !== 1'b0 && qdeny !== 1'b1 && n < QchTimeout) begin
      wait_core(1);
      n++;
    end
    if (qdeny === 1'b1) finish_test(1'b0, "quiesce denied (no interrupt is pending)");
    if (qaccept_n !== 1'b0) finish_test(1'b0, "quiesce request not answered");
    line = u_mem.read_word(tohost);
    word = line[64*tohost[3]+:64];
    qreq_n <= 1'b1;
    n = 0;
    while (qaccept_n !== 1'b1 && n < QchTimeout) begin
      wait_core(1);
      n++;
    end
    if (qaccept_n !== 1'b1) finish_test(1'b0, "quiesce not left after the request was released");
  endtask

  initial begin
    longint unsigned max_cycles;
    longint unsigned qch_period;
    longint unsigned xcheck_cycles;
    logic [63:0] tohost_addr;
    logic [63:0] exit_word;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("qch_period=%d", qch_period)) qch_period = 5000;
    if (!$value$plusargs("xcheck_cycles=%d", xcheck_cycles)) xcheck_cycles = 2000;
    rst_n = 1'b0;
    wait_core(RstCycles);
    @(negedge clk_core);
    rst_n = 1'b1;
    if ($test$plusargs("xcheck")) begin
      wait_core(XSettle);
      xcheck_on = 1'b1;
      $display("[gl] X check from core cycle %0d for %0d core cycles", cycle, xcheck_cycles);
      wait_core(int'(xcheck_cycles));
      finish_test(1'b1, "");
    end
    if (!$value$plusargs("tohost=%h", tohost_addr)) finish_test(1'b0, "no +tohost=<address>");
    exit_word = '0;
    while (exit_word == 0) begin
      wait_core(int'(qch_period));
      if (cycle > max_cycles) finish_test(1'b0, "no exit word within +max_cycles");
      if (bus_error_irq === 1'b1) finish_test(1'b0, "bus-error interrupt raised");
      quiesce_read(AddrW'(tohost_addr), exit_word);
      if ($isunknown(exit_word)) finish_test(1'b0, "tohost unknown in memory");
      $display("[gl] quiesce accepted at core cycle %0d, tohost %0h", cycle, exit_word);
    end
    if (exit_word == 64'd1) finish_test(1'b1, "");
    finish_test(1'b0, $sformatf("program reported fail code %0d", exit_word >> 1));
  end

endmodule
