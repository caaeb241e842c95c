// wk_tb_top: top-level testbench of wk_core (the configuration comes from the file list the
// testbench is built with). Instantiates the core with boot address 0x8000_0000 and hart ID
// 0, the clock and reset generator, the AXI4 memory agent (with the testbench device), the
// interrupt agent and the Q-Channel agent; the retire monitor is bound into the commit unit.
// The test ends when the program stores to tohost (value 1 passes, code<<1|1 fails with
// code), at the first divergence from Spike, or when the watchdog fires: +max_cycles core
// cycles in all, or +max_idle core cycles without a retirement. Then the AXI agent stops
// accepting requests, must become idle with every request answered once, and the result is
// printed as "[tb] TEST PASSED" or "[tb] TEST FAILED: <reason>" (exit status non-zero). A
// raised bus-error interrupt fails the test unless +allow_bus_error is given (the test flow,
// dv/tests/wk_progs.py, judges the programs' PERF lines). At every
// quiesce acceptance the memory agent's image of the program's range [qch_check_start,
// qch_check_end) (ELF symbols) must equal Spike's memory: the D-cache clean wrote every dirty
// line back. The wake monitor, bound into the core, measures WFI wake latency. The debugger
// sequencer (dv/tests/dbg) drives the JTAG port with the sequences that a program requests
// through the testbench device; a failed debugger check ends the test, and a test does not
// pass with a requested sequence unfinished.
module wk_tb_top;
  import wk_tb_pkg::*;
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned IdW = 4;
  localparam int unsigned AddrW = 56;
  localparam int unsigned DataW = 128;
  localparam logic [55:0] BootAddr = 56'h0000_0000_8000_0000;
  localparam logic [63:0] HartId = 64'd0;
  localparam longint unsigned DrainTimeout = 200000;
  // AXI IDs of the Debug Module's system bus accesses (doc/biu.rst, ID map)
  localparam logic [IdW-1:0] AxiRidSba = 4'd9;
  localparam logic [IdW-1:0] AxiWidSba = 4'd3;

  // Clocks and resets
  logic clk_core;
  logic clk_axi;
  logic rst_core_n;
  logic rst_axi_n;
  logic rst_dm_n;
  int unsigned axi_outstanding;  // AXI transactions the memory agent took and has not answered
  logic sba_r_taken;  // an R handshake of the Debug Module's system bus read ID
  logic sba_ar_taken;  // an AR handshake of the Debug Module's system bus read ID
  logic sba_aw_taken;  // an AW handshake of the Debug Module's system bus write ID
  // Interrupts and time
  logic irq_m_ext;
  logic irq_s_ext;
  logic irq_m_timer;
  logic irq_m_soft;
  logic [63:0] time_val;
  logic bus_error_irq;
  // Q-Channel
  logic qreq_n;
  logic qaccept_n;
  logic qdeny;
  logic qactive;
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
  // JTAG and the Debug Module's outputs
  logic jtag_tck;
  logic jtag_tms;
  logic jtag_tdi;
  logic jtag_trst_n;
  logic jtag_tdo;
  logic jtag_tdo_en;
  logic ndmreset;
  logic dmactive;
  logic stoptime;
  logic dbg_rst_dm_n;  // the debugger's Debug Module reset pulse, ANDed into rst_dm_ni
  // Testbench control
  logic drain;
  logic axi_idle;
  logic axi_balanced;
  string check_fail = "";  // set by a check outside the retire path; ends the test

  wk_tb_clk_rst u_clk_rst (
      .clk_core_o(clk_core),
      .clk_axi_o(clk_axi),
      .rst_core_no(rst_core_n),
      .rst_axi_no(rst_axi_n),
      .rst_dm_no(rst_dm_n),
      .axi_outstanding_i(axi_outstanding),
      .sba_r_i(sba_r_taken),
      .sba_ar_i(sba_ar_taken),
      .sba_aw_i(sba_aw_taken)
  );

  assign axi_outstanding = int'(u_axi_mem.n_aw - u_axi_mem.n_b + u_axi_mem.n_ar
                                - u_axi_mem.n_r_bursts);
  assign sba_r_taken = rvalid && rready && (rid == AxiRidSba);
  assign sba_ar_taken = arvalid && arready && (arid == AxiRidSba);
  assign sba_aw_taken = awvalid && awready && (awid == AxiWidSba);

  wk_core u_core (
      .clk_core_i(clk_core),
      .rst_core_ni(rst_core_n),
      .clk_axi_i(clk_axi),
      .rst_axi_ni(rst_axi_n),
      .test_en_i(1'b0),
      .hart_id_i(HartId),
      .boot_addr_i(BootAddr),
      .irq_m_ext_i(irq_m_ext),
      .irq_s_ext_i(irq_s_ext),
      .irq_m_timer_i(irq_m_timer),
      .irq_m_soft_i(irq_m_soft),
      .time_i(time_val),
      .bus_error_irq_o(bus_error_irq),
      .qreq_ni(qreq_n),
      .qaccept_no(qaccept_n),
      .qdeny_o(qdeny),
      .qactive_o(qactive),
      // Debug port: the debugger's JTAG agent (TRST_N low and TCK stopped until a program
      // asks for the debugger); the Debug Module reset of its own (released with the core's at
      // start, not by a reset of the core alone) and the debugger's pulse (dbg_rst_dm_n)
      .tck_i(jtag_tck),
      .tms_i(jtag_tms),
      .tdi_i(jtag_tdi),
      .trst_ni(jtag_trst_n),
      .tdo_o(jtag_tdo),
      .tdo_en_o(jtag_tdo_en),
      .rst_dm_ni(rst_dm_n && dbg_rst_dm_n),
      .ndmreset_o(ndmreset),
      .dmactive_o(dmactive),
      .stoptime_o(stoptime),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock(awlock),
      .m_axi_awcache(awcache),
      .m_axi_awprot(awprot),
      .m_axi_awqos(awqos),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arlock(arlock),
      .m_axi_arcache(arcache),
      .m_axi_arprot(arprot),
      .m_axi_arqos(arqos),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready)
  );

  wk_axi_mem_agent #(
      .IdW(IdW),
      .AddrW(AddrW),
      .DataW(DataW),
      .Stream(1)
  ) u_axi_mem (
      .clk_i(clk_axi),
      .rst_ni(rst_axi_n),
      .drain_i(drain),
      .idle_o(axi_idle),
      .balanced_o(axi_balanced),
      .s_axi_awid(awid),
      .s_axi_awaddr(awaddr),
      .s_axi_awlen(awlen),
      .s_axi_awsize(awsize),
      .s_axi_awburst(awburst),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata(wdata),
      .s_axi_wstrb(wstrb),
      .s_axi_wlast(wlast),
      .s_axi_wvalid(wvalid),
      .s_axi_wready(wready),
      .s_axi_bid(bid),
      .s_axi_bresp(bresp),
      .s_axi_bvalid(bvalid),
      .s_axi_bready(bready),
      .s_axi_arid(arid),
      .s_axi_araddr(araddr),
      .s_axi_arlen(arlen),
      .s_axi_arsize(arsize),
      .s_axi_arburst(arburst),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid(rid),
      .s_axi_rdata(rdata),
      .s_axi_rresp(rresp),
      .s_axi_rlast(rlast),
      .s_axi_rvalid(rvalid),
      .s_axi_rready(rready)
  );

  wk_irq_agent u_irq (
      .clk_i(clk_core),
      .rst_ni(rst_core_n),
      .irq_m_ext_o(irq_m_ext),
      .irq_s_ext_o(irq_s_ext),
      .irq_m_timer_o(irq_m_timer),
      .irq_m_soft_o(irq_m_soft),
      .time_o(time_val)
  );

  wk_qchannel_agent u_qchannel (
      .clk_i(clk_core),
      .rst_ni(rst_core_n),
      .qreq_no(qreq_n),
      .qaccept_ni(qaccept_n),
      .qdeny_i(qdeny),
      .qactive_i(qactive)
  );

  // The debugger: JTAG agent, sequence library and the sequencer of the programs' requests
  wk_dbg_seq u_dbg_seq (
      .clk_i     (clk_core),
      .tck_o     (jtag_tck),
      .tms_o     (jtag_tms),
      .tdi_o     (jtag_tdi),
      .trst_no   (jtag_trst_n),
      .tdo_i     (jtag_tdo),
      .tdo_en_i  (jtag_tdo_en),
      .ndmreset_i(ndmreset),
      .dmactive_i(dmactive),
      .stoptime_i(stoptime),
      .wfi_idle_i(u_core.rob_pmu_wfi_idle),
      .win_beat_i(u_core.dm_biu_win_line_beat_valid),
      .rst_dm_no (dbg_rst_dm_n)
  );

  // ---------------------------------------------------------------------------------------
  // Quiesce acceptance: memory image against Spike
  // ---------------------------------------------------------------------------------------
  longint unsigned qch_lo;
  longint unsigned qch_hi;
  int unsigned qch_checks = 0;
  logic qaccept_n_q = 1'b1;
  logic qdeny_q = 1'b0;

  // A denial reports the write responses still outstanding on AXI at that moment (the race
  // of a request with a wake interrupt while a write-back is on AXI).
  always @(posedge clk_core) begin
    qdeny_q <= qdeny;
    if (rst_core_n && qdeny && !qdeny_q) begin
      $display("[tb] quiesce denied with %0d write responses outstanding on AXI",
               u_axi_mem.b_q.size());
    end
  end

  initial begin
    qch_lo = '1;
    qch_hi = '1;
    @(posedge rst_core_n);
    qch_lo = wk_cosim_pkg::wk_elf_symbol("qch_check_start");
    qch_hi = wk_cosim_pkg::wk_elf_symbol("qch_check_end");
  end

  always @(posedge clk_core) begin
    logic [DataW-1:0] line;
    int ref_byte;
    int bad;
    qaccept_n_q <= qaccept_n;
    if (rst_core_n && qaccept_n_q && !qaccept_n && qch_lo != '1 && qch_hi != '1 &&
        qch_hi > qch_lo) begin
      bad = 0;
      for (longint unsigned a = qch_lo; a < qch_hi; a++) begin
        line = u_axi_mem.read_line(a);
        ref_byte = wk_cosim_pkg::wk_sb_mem_byte(a);
        if (ref_byte < 0 || line[8*(a%16)+:8] != 8'(ref_byte)) begin
          if (bad < 4) begin
            $display("[tb] quiesce: memory %h is %h, Spike has %0d", a, line[8*(a%16)+:8],
                     ref_byte);
          end
          bad++;
        end
      end
      qch_checks++;
      $display("[tb] quiesce %0d accepted: %0d bytes of [%h, %h) checked, %0d differ", qch_checks,
               qch_hi - qch_lo, qch_lo, qch_hi, bad);
      if (bad != 0 && check_fail == "") begin
        check_fail = $sformatf("quiesce accepted with %0d bytes of memory not written back", bad);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Test control and watchdog
  // ---------------------------------------------------------------------------------------
  function automatic void finish_test(bit pass, string reason);
    u_axi_mem.report();
    $display("[tb] %0d records retired in %0d core cycles", retired, core_cycle);
    if (pass) begin
      $display("[tb] TEST PASSED");
      $finish;
    end else begin
      $display("[tb] TEST FAILED: %s", reason);
      $fatal(1, "[tb] TEST FAILED: %s", reason);
    end
  endfunction

  initial begin
    longint unsigned max_cycles;
    longint unsigned max_idle;
    longint unsigned n;
    string reason;
    bit allow_bus_error;
    drain = 1'b0;
    allow_bus_error = $test$plusargs("allow_bus_error");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("max_idle=%d", max_idle)) max_idle = 20000;
    reason = "";
    while (test_status == TestRunning && reason == "") begin
      @(posedge clk_core);
      if (check_fail != "") begin
        reason = check_fail;
      end else if (dbg_fail != "") begin
        reason = dbg_fail;
      end else if (core_cycle >= max_cycles) begin
        reason = $sformatf("watchdog: %0d core cycles without end of test", max_cycles);
      end else if (core_cycle - last_retire_cycle > max_idle) begin
        reason = $sformatf("watchdog: no retirement for %0d core cycles (%0d retired)", max_idle,
                           retired);
      end
    end
    case (test_status)
      TestPass: begin
        reason = "";
        if (dbg_seq_q.size() != 0 || dbg_done != dbg_requests) begin
          reason = $sformatf("debugger: %0d of %0d requested sequences finished", dbg_done,
                             dbg_requests);
        end
      end
      TestFail: reason = $sformatf("program reported fail code %0d (0x%0h)", exit_code, exit_code);
      TestMismatch: reason = "retire trace diverged from Spike";
      TestError: reason = "scoreboard configuration error";
      default: ;
    endcase
    // Drain: no new AXI requests; every accepted one must be answered. The agent's ready and
    // idle outputs are registered: a request accepted in the first cycle of the drain (ready
    // was already high) shows in idle_o two edges later, so idle is read from the third edge.
    drain = 1'b1;
    repeat (3) @(posedge clk_axi);
    n = 0;
    while (!axi_idle && n < DrainTimeout) begin
      @(posedge clk_axi);
      n++;
    end
    @(posedge clk_axi);
    if (reason == "" && !axi_idle) reason = "AXI requests still outstanding after the drain";
    if (reason == "" && !axi_balanced) reason = "AXI requests and responses do not balance";
    if (reason == "" && bus_error_irq && !allow_bus_error) begin
      reason = "bus-error interrupt raised (+allow_bus_error accepts it)";
    end
    finish_test(reason == "", reason);
  end

  // The bus-error interrupt level, readable by programs through the testbench device
  always @(posedge clk_core) wk_tb_pkg::bus_error_irq = bus_error_irq;

endmodule
