// tb_dbg: unit test of the JTAG debug transport (wk_dbg_dtm) and the Debug Module
// (wk_dbg_dm) (doc/testplan_dbg.rst). The JTAG agent drives the DTM with TCK asynchronous to
// the core clock; the hart model executes the debug ROM, the abstract programs and the
// program buffer from the DM's window; the SBA slave answers system-bus accesses. Every DMI
// answer, window read, bus request and hart-control output is checked by the reference model
// (dbg_tb_model_pkg), every abstract register access end to end against the hart model's
// registers, and every DTM access against the request and answer at the DM's port (exactly
// one request per access, the answer the DM gave). Directed tests, then a random DMI sequence
// on a fixed seed, at several TCK and core clock periods, then the system-bus accesses lost
// at a reset of the bus domain. Passes with no error; a watchdog fails a hang.
module tb_dbg;
  timeunit 1ns; timeprecision 1ps;

  import wk_pkg::*;
  import wk_dbg_pkg::*;
  import wk_cfg_pkg::*;
  import dbg_tb_pkg::*;
  import dbg_tb_model_pkg::*;

  // ---- Clocks and resets
  logic clk = 1'b0;
  real  clk_ns = 2.5;
  logic rst_dm_raw_n;  // rst_dm_ni: the DM's reset as the SoC drives it
  logic rst_dm_n;  // the DM's reset from the core's reset generator for it
  logic rst_hart_n;  // the core's own reset
  logic rst_win_n;  // rst_win_ni: the bus domain's reset (the bus interface and the window's
                    // answers), changed at core clock edges as its reset generator's output

  initial begin
    #0.7;
    forever begin
      #(clk_ns / 2.0) clk = ~clk;
    end
  end

  // The Debug Module's reset generator as wk_core has it (the edge-asserted reset cell), the
  // core's reset and the bus domain's standing in for rst_core_ni and rst_axi_ni: asserted at
  // once only while both are low as well, else at a clock edge.
  wk_rst_gen u_dm_rst (
      .clk_i       (clk),
      .rst_ni      (rst_dm_raw_n),
      .rcv_rst_ni  (rst_hart_n || rst_win_n),
      .clr_i       (1'b0),
      .test_mode_i (1'b0),
      .rst_no      (rst_dm_n),
      .rst_state_no()
  );

  // ---- JTAG
  logic tck;
  logic tms;
  logic tdi;
  logic trst_n;
  logic tdo;
  logic tdo_en;

  wk_jtag_agent u_jtag (
      .tck_o   (tck),
      .tms_o   (tms),
      .tdi_o   (tdi),
      .trst_no (trst_n),
      .tdo_i   (tdo),
      .tdo_en_i(tdo_en)
  );

  // ---- DMI between DTM and DM; dmi_hold (t_sba_bus_reset) keeps a request waiting at the
  // crossing's output until a chosen cycle
  logic             dmi_req_valid;
  logic             dmi_req_ready;
  bit               dmi_hold = 0;
  logic             dm_dmi_req_valid;
  logic             dtm_dmi_req_ready;
  wk_dmi_req_t      dmi_req;
  logic             dmi_rsp_valid;
  logic             dmi_rsp_ready;
  wk_dmi_rsp_t      dmi_rsp;
  // ---- hart control
  logic             haltreq;
  logic             resethaltreq;
  logic             core_reset;
  logic             in_reset;
  logic             ndmreset;
  logic             dmactive;
  // ---- window
  logic             win_dev_valid;
  logic             win_dev_ready;
  wk_dev_req_t      win_dev_req;
  logic             win_dev_rsp_valid;
  wk_dev_rsp_t      win_dev_rsp;
  logic             win_line_valid;
  logic             win_line_ready;
  wk_line_rd_req_t  win_line_req;
  logic             win_line_beat_valid;
  wk_line_rd_beat_t win_line_beat;
  // ---- system bus
  logic             sba_valid;
  logic             sba_ready;
  wk_dev_req_t      sba_req;
  logic             sba_rsp_valid;
  wk_sba_rsp_t      sba_rsp;

  wk_dbg_dtm u_dtm (
      .test_mode_i    (1'b0),
      .tck_i          (tck),
      .tms_i          (tms),
      .tdi_i          (tdi),
      .trst_ni        (trst_n),
      .tdo_o          (tdo),
      .tdo_en_o       (tdo_en),
      .clk_i          (clk),
      .rst_ni         (rst_dm_n),
      .dmi_req_valid_o(dmi_req_valid),
      .dmi_req_ready_i(dtm_dmi_req_ready),
      .dmi_req_o      (dmi_req),
      .dmi_rsp_valid_i(dmi_rsp_valid),
      .dmi_rsp_ready_o(dmi_rsp_ready),
      .dmi_rsp_i      (dmi_rsp)
  );

  wk_dbg_dm u_dm (
      .clk_i                 (clk),
      .rst_ni                (rst_dm_n),
      .rst_win_ni            (rst_win_n),
      .rst_win_state_ni      (rst_win_n),
      .dmi_req_valid_i       (dm_dmi_req_valid),
      .dmi_req_ready_o       (dmi_req_ready),
      .dmi_req_i             (dmi_req),
      .dmi_rsp_valid_o       (dmi_rsp_valid),
      .dmi_rsp_ready_i       (dmi_rsp_ready),
      .dmi_rsp_o             (dmi_rsp),
      .dm_core_haltreq_o     (haltreq),
      .dm_core_resethaltreq_o(resethaltreq),
      .dm_core_reset_o       (core_reset),
      .core_dm_in_reset_i    (in_reset),
      .ndmreset_o            (ndmreset),
      .dmactive_o            (dmactive),
      .win_dev_valid_i       (win_dev_valid),
      .win_dev_ready_o       (win_dev_ready),
      .win_dev_req_i         (win_dev_req),
      .win_dev_rsp_valid_o   (win_dev_rsp_valid),
      .win_dev_rsp_o         (win_dev_rsp),
      .win_line_valid_i      (win_line_valid),
      .win_line_ready_o      (win_line_ready),
      .win_line_req_i        (win_line_req),
      .win_line_beat_valid_o (win_line_beat_valid),
      .win_line_beat_o       (win_line_beat),
      .dm_biu_sba_valid_o    (sba_valid),
      .biu_dm_sba_ready_i    (sba_ready),
      .dm_biu_sba_req_o      (sba_req),
      .biu_dm_sba_valid_i    (sba_rsp_valid),
      .biu_dm_sba_rsp_i      (sba_rsp)
  );

  dbg_tb_hart u_hart (
      .clk_i                (clk),
      .rst_ni               (rst_hart_n),
      .haltreq_i            (haltreq),
      .resethaltreq_i       (resethaltreq),
      .reset_i              (core_reset),
      .in_reset_o           (in_reset),
      .win_dev_valid_o      (win_dev_valid),
      .win_dev_ready_i      (win_dev_ready),
      .win_dev_req_o        (win_dev_req),
      .win_dev_rsp_valid_i  (win_dev_rsp_valid),
      .win_dev_rsp_i        (win_dev_rsp),
      .win_line_valid_o     (win_line_valid),
      .win_line_ready_i     (win_line_ready),
      .win_line_req_o       (win_line_req),
      .win_line_beat_valid_i(win_line_beat_valid),
      .win_line_beat_i      (win_line_beat)
  );

  assign dm_dmi_req_valid  = dmi_req_valid && !dmi_hold;
  assign dtm_dmi_req_ready = dmi_req_ready && !dmi_hold;

  dbg_tb_sba u_sba (
      .clk_i      (clk),
      .rst_ni     (rst_win_n),
      .req_valid_i(sba_valid),
      .req_ready_o(sba_ready),
      .req_i      (sba_req),
      .rsp_valid_o(sba_rsp_valid),
      .rsp_o      (sba_rsp)
  );

  dbg_tb_cov u_cov ();

  // ---- Reference model and port monitors
  dm_model model;
  dbg_ev   dmi_pending[$];
  typedef struct {
    logic [1:0]  op;
    logic [6:0]  addr;
    logic [31:0] wdata;
    logic [31:0] rdata;
    logic [1:0]  resp;
  } port_acc_t;
  port_acc_t port_log[$];
  int unsigned errs = 0;
  bit last_in_reset = 0;
  bit last_win = 0;
  string phase_name = "start";

  initial model = new();

  // Port counts of the reset tests (dbg_tb_tests.svh): DMI requests the DM took, window
  // device requests and line beats owed to the hart.
  int unsigned dm_takes = 0;
  int          dev_owed = 0;
  int          beats_owed = 0;

  always @(posedge clk) begin
    if (dm_dmi_req_valid && dmi_req_ready && rst_dm_n) dm_takes++;
    if (win_dev_valid && win_dev_ready) dev_owed++;
    if (win_dev_rsp_valid) dev_owed--;
    if (win_line_valid && win_line_ready) beats_owed += 4;
    if (win_line_beat_valid) beats_owed--;
    if (!rst_hart_n) begin
      dev_owed   = 0;
      beats_owed = 0;
    end
  end

  // Reset skew of the DMI crossings (t_xing_skew): with skew_on, the read-pointer registers
  // of a crossing's read side keep their value for skew_ns after that side's reset falls, as
  // if their reset arrived that much later than the reset of the synchronized write pointer.
  // The shadows follow the registers while the side is out of reset.
  bit         skew_on = 0;
  real        skew_ns = 0.0;
  logic [2:0] req_gray_sh;
  logic [2:0] req_ptr_sh;
  logic [2:0] rsp_gray_sh;
  logic [2:0] rsp_ptr_sh;

  always @(u_dtm.u_req_cdc.rd_gray_q or u_dtm.u_req_cdc.rd_ptr_q) begin
    if (u_dtm.u_req_cdc.rd_side_rst_n) begin
      req_gray_sh = u_dtm.u_req_cdc.rd_gray_q;
      req_ptr_sh  = u_dtm.u_req_cdc.rd_ptr_q;
    end
  end

  always @(u_dtm.u_rsp_cdc.rd_gray_q or u_dtm.u_rsp_cdc.rd_ptr_q) begin
    if (u_dtm.u_rsp_cdc.rd_side_rst_n) begin
      rsp_gray_sh = u_dtm.u_rsp_cdc.rd_gray_q;
      rsp_ptr_sh  = u_dtm.u_rsp_cdc.rd_ptr_q;
    end
  end

  always @(negedge u_dtm.u_req_cdc.rd_side_rst_n) begin
    if (skew_on) begin
      force u_dtm.u_req_cdc.rd_gray_q = req_gray_sh;
      force u_dtm.u_req_cdc.rd_ptr_q = req_ptr_sh;
      #(skew_ns);
      release u_dtm.u_req_cdc.rd_gray_q;
      release u_dtm.u_req_cdc.rd_ptr_q;
    end
  end

  always @(negedge u_dtm.u_rsp_cdc.rd_side_rst_n) begin
    if (skew_on) begin
      force u_dtm.u_rsp_cdc.rd_gray_q = rsp_gray_sh;
      force u_dtm.u_rsp_cdc.rd_ptr_q = rsp_ptr_sh;
      #(skew_ns);
      release u_dtm.u_rsp_cdc.rd_gray_q;
      release u_dtm.u_rsp_cdc.rd_ptr_q;
    end
  end

  // Answers seen at the TCK side of the response crossing while rsp_quiet is set (no answer
  // written into it meanwhile).
  bit          rsp_quiet = 0;
  int unsigned rsp_spurious = 0;

  always @(posedge tck) begin
    if (rsp_quiet && u_dtm.rsp_rd_valid) rsp_spurious++;
  end

  always @(posedge clk) begin
    cycle++;
    if (rst_dm_n) begin
      if (dm_dmi_req_valid && dmi_req_ready) begin
        dbg_ev e;
        e = new();
        e.kind = EvDmi;
        e.op = dmi_req.op;
        e.addr = dmi_req.addr;
        e.wdata = dmi_req.data;
        push_ev(e);
        dmi_pending.push_back(e);
      end
      if (dmi_rsp_valid && dmi_rsp_ready) begin
        if (dmi_pending.size() == 0) begin
          $error("[tb_dbg] DMI answer without a request");
          errs++;
        end else begin
          dbg_ev e;
          port_acc_t p;
          e = dmi_pending.pop_front();
          e.rdata = dmi_rsp.data;
          e.resp = dmi_rsp.resp;
          e.done = 1;
          p.op = e.op;
          p.addr = e.addr;
          p.wdata = e.wdata;
          p.rdata = e.rdata;
          p.resp = e.resp;
          port_log.push_back(p);
          u_cov.sample_dmi(e.op, e.addr, e.wdata, e.rdata);
        end
      end
      if (in_reset != last_in_reset) push_level_ev(EvInReset, in_reset);
      last_in_reset <= in_reset;
      if (rst_win_n != last_win) push_level_ev(EvBusReset, rst_win_n);
      last_win <= rst_win_n;
    end
    model.log_outputs(cycle, {dmactive, ndmreset, core_reset, resethaltreq, haltreq});
    // outputs are checked from the first cycle after the DM's reset on
    if (!rst_dm_n) model.out_from = cycle + 1;
    else model.process(cycle);
  end

  // ---- Helpers
  task automatic fail(string msg);
    errs++;
    $error("[tb_dbg] %s: %s", phase_name, msg);
  endtask

  task automatic check(bit ok, string msg);
    if (!ok) fail(msg);
  endtask

  task automatic core_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // The DTM delivered exactly this access to the DM and returned its answer.
  task automatic check_port(logic [1:0] op, logic [6:0] a, logic [31:0] wd, logic [31:0] rd,
                            logic [1:0] st);
    core_cycles(2);
    if (st != 0) fail($sformatf("DMI access 0x%02h status %0d", a, st));
    if (port_log.size() != 1) begin
      fail($sformatf("DMI access 0x%02h reached the DM %0d times", a, port_log.size()));
    end else begin
      port_acc_t p;
      p = port_log[0];
      if (p.op != op || p.addr != a || (op == 2 && p.wdata != wd))
        fail(
            $sformatf(
            "DM saw op %0d 0x%02h 0x%08h for op %0d 0x%02h 0x%08h", p.op, p.addr, p.wdata, op, a, wd
            ));
      if (op == 1 && p.rdata != rd)
        fail($sformatf("DTM returned 0x%08h for 0x%02h, the DM answered 0x%08h", rd, a, p.rdata));
    end
    port_log.delete();
  endtask

  // DMI accesses of the tests go through one server thread (Verilator inlines every task
  // call, so each test's call sites stay small).
  typedef struct {
    bit          write;
    logic [6:0]  addr;
    logic [31:0] data;
  } acc_t;
  acc_t               acc_q          [$];
  logic        [31:0] acc_res        [int unsigned];
  int unsigned        acc_issued = 0;
  int unsigned        acc_done = 0;

  initial begin
    forever begin
      acc_t c;
      logic [1:0] st;
      logic [31:0] d;
      wait (acc_q.size() != 0);
      c = acc_q.pop_front();
      d = '0;
      if (c.write) u_jtag.dmi_write(c.addr, c.data, st);
      else u_jtag.dmi_read(c.addr, d, st);
      check_port(c.write ? 2'd2 : 2'd1, c.addr, c.data, d, st);
      acc_res[acc_done] = d;
      acc_done++;
    end
  end

  task automatic dmi_acc(bit write, logic [6:0] a, logic [31:0] wd, output logic [31:0] d);
    int unsigned t;
    acc_t c;
    c.write = write;
    c.addr = a;
    c.data = wd;
    t = acc_issued++;
    acc_q.push_back(c);
    wait (acc_done > t);
    d = acc_res[t];
    acc_res.delete(t);
  endtask

  task automatic wr(logic [6:0] a, logic [31:0] d);
    logic [31:0] unused;
    dmi_acc(1, a, d, unused);
  endtask

  task automatic rd(logic [6:0] a, output logic [31:0] d);
    dmi_acc(0, a, '0, d);
  endtask

  // Reads until (value & mask) == want; fails after n reads.
  task automatic poll(logic [6:0] a, logic [31:0] mask, logic [31:0] want, int unsigned n,
                      output logic [31:0] v);
    for (int unsigned i = 0; i < n; i++) begin
      rd(a, v);
      if ((v & mask) == want) return;
      core_cycles(20);
    end
    fail($sformatf("0x%02h stays 0x%08h (mask 0x%08h, want 0x%08h)", a, v, mask, want));
  endtask

  localparam logic [31:0] Active = 32'h1;

  task automatic halt();
    logic [31:0] v;
    wr(DmControl, Active | (32'h1 << DcHaltreq));
    poll(DmStatus, 32'h200, 32'h200, 200, v);
    wr(DmControl, Active);
  endtask

  task automatic resume();
    logic [31:0] v;
    wr(DmControl, Active | (32'h1 << DcResumereq));
    poll(DmStatus, 32'h2_0000, 32'h2_0000, 200, v);
    check(v[11] || v[9], "after resume neither running nor halted again");
  endtask

  // Waits for the command to finish; returns cmderr and clears it.
  task automatic cmd_wait(output logic [2:0] err);
    logic [31:0] v;
    poll(DmAbstractcs, 32'h1000, 32'h0, 5000, v);
    err = v[10:8];
    if (err != 0) wr(DmAbstractcs, 32'h700);
  endtask

  function automatic logic [31:0] cmd_reg(int unsigned regno, bit write, bit w64, bit transfer,
                                          bit postexec);
    return {8'h0, 1'b0, w64 ? 3'd3 : 3'd2, 1'b0, postexec, transfer, write, 16'(regno)};
  endfunction

  task automatic reg_read(int unsigned regno, bit w64, output logic [63:0] v,
                          output logic [2:0] err);
    logic [31:0] lo;
    logic [31:0] hi;
    wr(DmCommand, cmd_reg(regno, 0, w64, 1, 0));
    cmd_wait(err);
    rd(DmData0, lo);
    hi = 0;
    if (w64) rd(DmData1, hi);
    v = {hi, lo};
  endtask

  task automatic reg_write(int unsigned regno, bit w64, logic [63:0] v, output logic [2:0] err);
    wr(DmData0, v[31:0]);
    if (w64) wr(DmData1, v[63:32]);
    wr(DmCommand, cmd_reg(regno, 1, w64, 1, 0));
    cmd_wait(err);
  endtask

  // The hart model's value of a register (end-to-end check of abstract accesses).
  function automatic longint unsigned hart_reg(int unsigned regno);
    // while the hart is parked its s0 is in dscratch0 (the ROM's save)
    if (regno == 'h1008) return u_hart.iss.dscratch0;
    if (regno >= 'h1000 && regno < 'h1020) return u_hart.iss.x[regno-'h1000];
    if (regno >= 'h1020 && regno < 'h1040) return u_hart.iss.f[regno-'h1020];
    if (regno == CsrDscratch0 || regno == CsrDscratch1) return u_hart.iss.dscratch0;
    return u_hart.iss.csr_read(regno);
  endfunction

  task automatic progbuf_load(logic [31:0] p[$]);
    foreach (p[i]) wr(DmProgbuf0 + 7'(i), p[i]);
  endtask

  // ---- Tests
  `include "dbg_tb_tests.svh"

  initial begin
    rst_dm_raw_n = 1'b0;
    rst_hart_n   = 1'b0;
    rst_win_n    = 1'b0;
    #20;
    @(posedge clk);
    rst_dm_raw_n <= 1'b1;
    core_cycles(3);
    rst_hart_n <= 1'b1;
    rst_win_n  <= 1'b1;
    core_cycles(10);
    run_all();
    t_sba_bus_reset();
    core_cycles(200);
    model.process(cycle, 1);
    if (!model.idle()) fail($sformatf("%0d events left unprocessed", ev_q.size()));
    errs += model.errors + u_jtag.errors + u_hart.errors + u_sba.errors;
    $display("[tb_dbg] %0d model events, %0d reorderings, at most %0d hypotheses", model.events,
             model.forks, model.max_hyps);
    $display("[tb_dbg] hart: %0d debug entries, %0d command ends, %0d resumes, %0d instructions",
             u_hart.entries, u_hart.cmd_ends, u_hart.resumes, u_hart.insns);
    $display("[tb_dbg] JTAG: %0d DMI accesses, %0d busy retries; SBA: %0d requests, %0d %s",
             u_jtag.dmi_ops, u_jtag.dmi_retries, u_sba.reqs, u_sba.dropped,
             "answers dropped at a bus reset");
    if (errs == 0) $display("[tb_dbg] PASS");
    else $fatal(1, "[tb_dbg] FAIL: %0d errors", errs);
    $finish;
  end

  initial begin
    #200ms;
    $fatal(1, "[tb_dbg] time-out in %s", phase_name);
  end

endmodule
