// tb_pmu: unit testbench of the power controller wk_pmu (doc/pmu.rst, doc/testplan.rst).
// The project's Q-Channel controller agent drives QREQn (its protocol checker bound to it); a
// model of the core's units drives the idle and busy flags, each unit advancing only on an edge
// of its own gated clock; the clean engine answers done once while the clean is requested.
// A reference model of the sequencer written from doc/pmu.rst predicts every output in every
// cycle and which gated clocks may tick; any difference prints the cycle, the state and the
// signals and fails. Independent checks: edge counts of the gated clocks in light idle and in
// the stopped state (zero), QACCEPTn falls only after the core was seen drained, cleaned and
// quiet, a request with a wake pending is denied, and asynchronous resets in every state
// return to RUN with QACCEPTn high and QDENY low. The Debug Module's halt request and the
// hart's debug mode are driven at random (doc/debug.rst, power controller): the halt request
// wakes light idle and raises QACTIVE, and either denies a quiesce request. System bus
// requests (often in QUIET and STOPPED) raise QACTIVE, delay the accept and are granted only
// with QACCEPTn high; the front end raises prefetch triggers while a WFI waits, so one may be
// held through light idle. Fails if a specified transition, a reset in some state, a denial
// for debug alone, a halt request in light idle, a system bus request in QUIET or STOPPED or
// a held trigger was never seen. Plusargs: +seed=N, +cycles=N, +max_err=N (mismatches
// printed in full), +trace_from=N +trace_to=N (every cycle's state and signals).
module tb_pmu
  import wk_tb_pkg::*;
;

  localparam int unsigned Period = 10;  // ns; inputs change 1 ns after an edge
  localparam int unsigned NumClk = 7;  // fe, be, mem, fpu, pf, walk, lsq

  typedef enum int {
    SRun,
    SIdle,
    SStop,
    SClean,
    SQuiet,
    SStopped,
    SExit,
    SDenyWait,
    SDeny,
    SNum
  } st_e;

  // DUT ports
  logic clk;
  logic rst_n;
  logic qreq_n;
  logic qaccept_n;
  logic qdeny;
  logic qactive;
  logic [3:0] irq_lines;
  logic [3:0] irq_en;
  logic wake;
  logic haltreq;  // Debug Module halt request: a wake, and a quiesce request is denied
  logic halted;  // the hart is in debug mode: a quiesce request is denied
  logic sba_valid;  // Debug Module system bus request
  logic sba_hold;  // ... held by the power controller
  logic wfi_idle;
  logic rob_empty;
  logic isu_idle;
  logic exu_idle;
  logic ifu_idle;
  logic lsu_busy;
  logic dc_busy;
  logic biu_idle;
  logic fpu_busy;
  logic pf_busy;
  logic mmu_busy;
  logic lsq_busy;
  logic dclean_req;
  logic dclean_done;
  logic dis_stop;
  logic [NumClk-1:0] gclk;

  wk_pmu u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .test_en_i            (1'b0),
      .qreq_ni              (qreq_n),
      .qaccept_no           (qaccept_n),
      .qdeny_o              (qdeny),
      .qactive_o            (qactive),
      .irq_lines_i          (irq_lines),
      .csr_pmu_irq_en_i     (irq_en),
      .csr_pmu_wake_i       (wake),
      .dm_core_haltreq_i    (haltreq),
      .csr_pmu_debug_mode_i (halted),
      .dm_pmu_sba_valid_i   (sba_valid),
      .pmu_biu_sba_hold_o   (sba_hold),
      .rob_pmu_wfi_idle_i   (wfi_idle),
      .rob_pmu_empty_i      (rob_empty),
      .isu_pmu_idle_i       (isu_idle),
      .exu_pmu_idle_i       (exu_idle),
      .ifu_pmu_idle_i       (ifu_idle),
      .lsu_pmu_busy_i       (lsu_busy),
      .dc_pmu_busy_i        (dc_busy),
      .biu_pmu_idle_i       (biu_idle),
      .fpu_pmu_busy_i       (fpu_busy),
      .pf_pmu_busy_i        (pf_busy),
      .mmu_pmu_busy_i       (mmu_busy),
      .lsu_pmu_lsq_busy_i   (lsq_busy),
      .pmu_lsu_dclean_req_o (dclean_req),
      .lsu_pmu_dclean_done_i(dclean_done),
      .pmu_dis_stop_o       (dis_stop),
      .clk_fe_o             (gclk[0]),
      .clk_be_o             (gclk[1]),
      .clk_mem_o            (gclk[2]),
      .clk_fpu_o            (gclk[3]),
      .clk_pf_o             (gclk[4]),
      .clk_walk_o           (gclk[5]),
      .clk_lsq_o            (gclk[6])
  );

  wk_qchannel_agent u_qch (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .qreq_no   (qreq_n),
      .qaccept_ni(qaccept_n),
      .qdeny_i   (qdeny),
      .qactive_i (qactive)
  );

  // ---------------------------------------------------------------------------------------
  // Clock and gated-clock edge counters
  // ---------------------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = ~clk;
  end

  int unsigned edges[NumClk];
  for (genvar g = 0; g < NumClk; g++) begin : g_cnt
    initial edges[g] = 0;
    always @(posedge gclk[g]) edges[g]++;
  end

  string clk_name[NumClk] = '{"fe", "be", "mem", "fpu", "pf", "walk", "lsq"};
  string st_name[SNum] = '{
      "RUN",
      "IDLE",
      "STOP",
      "CLEAN",
      "QUIET",
      "STOPPED",
      "EXIT",
      "DENY_WAIT",
      "DENY"
  };

  // ---------------------------------------------------------------------------------------
  // Random helpers
  // ---------------------------------------------------------------------------------------
  function automatic int unsigned rnd(int unsigned n);  // 0 .. n-1
    return (n == 0) ? 0 : ($urandom % n);
  endfunction
  function automatic bit chance(int unsigned n);  // probability 1/n
    return rnd(n) == 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Reference model of the sequencer (doc/pmu.rst, Q-Channel and Clock gates)
  // ---------------------------------------------------------------------------------------
  st_e  st;  // state in the current cycle
  st_e  nst;  // state after the next edge
  logic sy1;  // QREQn synchronizer, two stages
  logic sy2;

  function automatic bit m_qaccept_n(st_e s);
    return !(s == SStopped || s == SExit);
  endfunction
  function automatic bit m_qdeny(st_e s);
    return s == SDenyWait || s == SDeny;
  endfunction
  function automatic bit m_dis_stop(st_e s);
    return s == SStop || s == SClean || s == SQuiet || s == SStopped || s == SDenyWait;
  endfunction
  function automatic bit m_clean_req(st_e s);
    return s == SClean || s == SDenyWait;
  endfunction
  function automatic bit m_active(st_e s);
    return !(s == SIdle || s == SStopped);
  endfunction
  function automatic bit m_main_en(st_e s, bit w);
    return !((s == SIdle && !w) || s == SStopped);
  endfunction

  // Conditions of doc/pmu.rst computed from the sampled inputs.
  bit c_idle;
  bit c_drained;
  bit c_quiet;
  bit amb_clean;
  int unsigned amb_clean_seen;
  bit [NumClk-1:0] exp_en;
  bit exp_valid;

  // ---------------------------------------------------------------------------------------
  // Model of the core's units (each advances on an edge of its gated clock only)
  // ---------------------------------------------------------------------------------------
  typedef enum int {
    PWork,
    PWfiPend,
    PWfiHead
  } prog_e;
  prog_e prog;
  // ops in decode, dispatched at the next be edge unless stopped
  int dec_i;
  int dec_f;
  int dec_m;
  // ops in the ROB, of which completed
  int rob_cnt;
  int comp_cnt;
  // ops in the issue queues by type
  int isu_i;
  int isu_f;
  int isu_m;
  int exu_cnt;  // integer ops executing
  int fpu_cnt;  // FP ops in the FPU (FPU registers)
  int lsq_cnt;  // memory ops in the load/store queues
  int lsu_pipe;  // memory ops in the LSU pipeline
  int mshr_cnt;  // ops waiting on a D-cache miss
  longint unsigned mshr_until;
  int st_wait;  // completed stores in the LSQ waiting for commit
  int sb_cnt;  // committed stores not yet written to the D-cache
  int dirty;  // dirty lines in the D-cache
  bit walk_req;  // TLB miss waiting for the walker
  int walk_cnt;
  bit pf_trig;  // prefetch trigger waiting for the prefetcher
  int pf_cnt;
  int imiss;  // I-cache misses outstanding
  longint unsigned imiss_until;
  longint unsigned bus_until;  // last AXI transaction outstanding until this cycle
  bit cl_active;
  bit cl_given;
  int cl_cnt;
  int unsigned swp_cnt;  // cycles left of a directly driven wake source
  int unsigned hrq_cnt;  // cycles left of a halt request
  int unsigned hlt_cnt;  // cycles left of debug mode
  int unsigned irq_hold[4];
  int sba_st;  // system bus engine: 0 idle, 1 request valid, 2 on the bus
  longint unsigned sba_until;
  // the CSR file's interrupt synchronizers (free clock)
  logic [3:0] irq_s1;
  logic [3:0] irq_s2;

  // Samples of the DUT outputs at the end of the previous cycle.
  bit smp_req;
  bit smp_stop;
  bit smp_wake;
  bit smp_deny;
  logic smp_qreq;
  bit smp_sync_req;
  bit smp_hold;

  // ---------------------------------------------------------------------------------------
  // Statistics and checks
  // ---------------------------------------------------------------------------------------
  longint unsigned cyc;
  longint unsigned ncycles;
  longint unsigned trace_from;
  longint unsigned trace_to;
  int unsigned seed;
  int unsigned errors;
  int unsigned max_err;  // mismatches printed in full
  int unsigned trans[SNum][SNum];
  int unsigned resets_in[SNum];
  int unsigned visits[SNum];
  longint unsigned idle_cycles;
  longint unsigned idle_edges;
  longint unsigned stopped_cycles;
  longint unsigned stopped_edges;
  int unsigned races;
  int unsigned near_races;
  int unsigned accepts;
  int unsigned denies;
  int unsigned wake_req_denied;
  int unsigned halt_req_denied;  // requests denied for debug mode or a halt request only
  int unsigned halt_wakes;  // light-idle cycles ended by a halt request alone
  int unsigned long_cleans;
  int unsigned races_bus;  // races with a transaction outstanding on AXI
  int unsigned sba_quiet;  // QUIET cycles with a system bus request waiting
  int unsigned sba_stopped;  // STOPPED cycles with a system bus request waiting
  int unsigned held_trig;  // light-idle entries with a prefetch trigger held
  // Independent Q-Channel check state: what was seen since the synchronized request fell.
  bit seen_req;
  bit seen_drained;
  bit seen_done;
  bit expect_deny;

  // Reset scheduling
  bit in_reset;
  bit rst_open_m;  // the power controller's reset-open flop: set by the reset, cleared by an edge
  int unsigned rst_left;
  int unsigned rst_gap;
  st_e rst_target;
  int unsigned rst_wait;

  // Request scheduling
  bit req_pending;
  bit rel_pending;

  int unsigned kinds[string];  // mismatches by kind
  task automatic fail(string what);
    errors++;
    if (kinds.exists({st_name[st], ": ", what})) kinds[{st_name[st], ": ", what}]++;
    else kinds[{st_name[st], ": ", what}] = 1;
    if (errors <= max_err) begin
      $display("[tb_pmu] MISMATCH cycle %0d state %s: %s", cyc, st_name[st], what);
      $display("[tb_pmu]   qreq_n=%b sync=%b qaccept_n=%b qdeny=%b qactive=%b dis_stop=%b", qreq_n,
               sy2, qaccept_n, qdeny, qactive, dis_stop);
      $display("[tb_pmu]   clean_req=%b done=%b wake=%b irq=%b mie=%b wfi=%b rob_empty=%b",
               dclean_req, dclean_done, wake, irq_lines, irq_en, wfi_idle, rob_empty);
      $display("[tb_pmu]   isu=%b exu=%b ifu=%b lsu_b=%b dc_b=%b biu=%b fpu=%b pf=%b mmu=%b lsq=%b",
               isu_idle, exu_idle, ifu_idle, lsu_busy, dc_busy, biu_idle, fpu_busy, pf_busy,
               mmu_busy, lsq_busy);
    end
  endtask

  `include "wk_pmu_tb_units.svh"

  // Next state of the sequencer from the inputs of this cycle (doc/pmu.rst, sequencer table).
  // w: a wake (mip & mie, or a halt request); dn: a quiesce request is denied (a wake, or the
  // hart halted; doc/pmu.rst, Q-Channel, and doc/debug.rst, power controller).
  function automatic st_e next_state(st_e s, bit req, bit w, bit dn, bit idle, bit drn, bit qt,
                                     bit done);
    case (s)
      SRun: return req ? (dn ? SDeny : SStop) : (idle ? SIdle : SRun);
      SIdle: return w ? SRun : (req ? SStop : SIdle);
      SStop: return dn ? SDeny : (drn ? SClean : SStop);
      SClean: return done ? SQuiet : (dn ? SDenyWait : SClean);
      SQuiet: return dn ? SDeny : (qt ? SStopped : SQuiet);
      SStopped: return req ? SStopped : SExit;
      SExit: return SRun;
      SDenyWait: return done ? SDeny : SDenyWait;
      SDeny: return req ? SDeny : SRun;
      default: return SRun;
    endcase
  endfunction

  // End of a cycle (1 ns before the edge): compare every output with the model, compute the
  // expected gate enables and the next state.
  task automatic pre_edge();
    bit req;
    bit wk;  // wake of the sequencer
    bit dn;  // deny condition of the sequencer
    if (!rst_n) begin
      if (qaccept_n !== 1'b1 || qdeny !== 1'b0) fail("reset: QACCEPTn not high or QDENY not low");
      exp_valid = 0;
      return;
    end
    visits[st]++;
    if (cyc >= trace_from && cyc <= trace_to) begin
      $display("[tb_pmu] trace cycle %0d model %s", cyc, st_name[st]);
      $display("[tb_pmu]   qreq_n=%b sync=%b qaccept_n=%b qdeny=%b qactive=%b dis_stop=%b", qreq_n,
               sy2, qaccept_n, qdeny, qactive, dis_stop);
      $display("[tb_pmu]   clean_req=%b done=%b wake=%b irq=%b mie=%b wfi=%b rob_empty=%b",
               dclean_req, dclean_done, wake, irq_lines, irq_en, wfi_idle, rob_empty);
      $display("[tb_pmu]   isu=%b exu=%b ifu=%b lsu_b=%b dc_b=%b biu=%b fpu=%b pf=%b mmu=%b lsq=%b",
               isu_idle, exu_idle, ifu_idle, lsu_busy, dc_busy, biu_idle, fpu_busy, pf_busy,
               mmu_busy, lsq_busy);
    end
    if (qaccept_n !== m_qaccept_n(st)) fail($sformatf("QACCEPTn expected %b", m_qaccept_n(st)));
    if (qdeny !== m_qdeny(st)) fail($sformatf("QDENY expected %b", m_qdeny(st)));
    // EXIT: "dispatch resumes: RUN" does not say whether dispatch is already released in EXIT.
    if (st != SExit && dis_stop !== m_dis_stop(st))
      fail($sformatf("dispatch stop expected %b", m_dis_stop(st)));
    if (dclean_req !== m_clean_req(st))
      fail($sformatf("clean request expected %b", m_clean_req(st)));
    if (qactive !== (m_active(st) || ((irq_lines & irq_en) != '0) || haltreq || sba_valid))
      fail("QACTIVE differs from active | (irq lines & mie) | haltreq | system bus request");
    if (sba_hold !== !m_qaccept_n(st)) fail("system bus hold differs from QACCEPTn low");
    if (st == SQuiet && sba_valid) sba_quiet++;
    if (st == SStopped && sba_valid) sba_stopped++;
    wk = wake || haltreq;
    dn = wk || halted;
    c_idle = wfi_idle && !wk && isu_idle && exu_idle && !lsu_busy && !dc_busy && ifu_idle &&
        biu_idle && !sba_valid && !fpu_busy && !pf_busy && !mmu_busy;
    c_drained = (rob_empty || wfi_idle) && isu_idle && exu_idle;
    c_quiet = ifu_idle && !dc_busy && biu_idle && !sba_valid && !fpu_busy && !pf_busy &&
        !mmu_busy && !lsu_busy;
    exp_en[0] = m_main_en(st, wk || !sy2);
    exp_en[1] = exp_en[0];
    exp_en[2] = exp_en[0];
    exp_en[3] = exp_en[0] && fpu_busy;
    exp_en[4] = exp_en[0] && pf_busy;
    exp_en[5] = exp_en[0] && mmu_busy;
    exp_en[6] = exp_en[0] && lsq_busy;
    // Every gate is open while the reset is asserted and at the first edge after its release
    // (doc/pmu.rst, Clock gates).
    if (rst_open_m) exp_en = '1;
    exp_valid = 1;
    req = !sy2;
    nst = next_state(st, req, wk, dn, c_idle, c_drained, c_quiet, dclean_done);
    // CLEAN with done and a wake in the same cycle: the table gives QUIET for done and
    // DENY_WAIT for a wake, whose clean has then completed; QUIET (which denies on the wake at
    // the next edge) and DENY are both accepted, told apart by QDENY after the edge.
    amb_clean = st == SClean && dclean_done && dn;
    if (amb_clean) amb_clean_seen++;
    // Independent Q-Channel checks, from the inputs only.
    if (req && !seen_req) begin
      seen_req = 1;
      seen_drained = 0;
      seen_done = 0;
      expect_deny = dn && (st == SRun);
      if (expect_deny && !wk) halt_req_denied++;
      if (st == SRun && wk && !smp_wake) begin
        races++;
        if (!biu_idle) races_bus++;
      end
    end
    if (!req) begin
      seen_req = 0;
      expect_deny = 0;
    end
    if (seen_req && c_drained) seen_drained = 1;
    if (seen_req && seen_drained && dclean_req && dclean_done) seen_done = 1;
    smp_sync_req = req;
    smp_hold = sba_hold;
    if (st == SIdle && !wk && !req) idle_cycles++;
    if (st == SIdle && haltreq && !wake) halt_wakes++;
    if (st == SStopped) stopped_cycles++;
    smp_req  = dclean_req;
    smp_qreq = qreq_n;
    smp_stop = dis_stop;
    smp_wake = wk;
    smp_deny = dn;
  endtask

  // Just after an edge: check which gated clocks ticked, advance the model and the units.
  int unsigned last_edges[NumClk];
  task automatic post_edge();
    bit [NumClk-1:0] e;
    bit entered_idle;
    entered_idle = 0;
    for (int g = 0; g < NumClk; g++) begin
      e[g] = edges[g] != last_edges[g];
      if (edges[g] - last_edges[g] > 1) fail($sformatf("clk_%s: two edges", clk_name[g]));
      last_edges[g] = edges[g];
    end
    if (exp_valid && rst_n) begin
      for (int g = 0; g < NumClk; g++)
      if (e[g] != exp_en[g])
        fail($sformatf("clk_%s edge %0b, enable rule gives %0b", clk_name[g], e[g], exp_en[g]));
      if (st == SIdle && !smp_wake && !smp_sync_req && e != '0) idle_edges++;
      if (st == SStopped && e != '0) stopped_edges++;
      if (amb_clean && qdeny === 1'b1) nst = SDeny;
      if (nst != st) trans[st][nst]++;
      entered_idle = st != SIdle && nst == SIdle;
      // QACCEPTn falls only after the core was seen drained, cleaned and quiet.
      if (m_qaccept_n(st) && !m_qaccept_n(nst)) begin
        if (!(seen_drained && seen_done && c_quiet && !smp_deny))
          fail("model accepts without drained, cleaned and quiet");
      end
      if (qaccept_n === 1'b0 && m_qaccept_n(st)) begin
        accepts++;
        if (!(seen_drained && seen_done && c_quiet))
          fail("QACCEPTn fell before the core was quiet");
        if (expect_deny) fail("request with a pending wake was accepted");
      end
      if (qdeny === 1'b1 && !m_qdeny(st)) begin
        denies++;
        if (expect_deny) wake_req_denied++;
      end
      st = nst;
    end
    if (!rst_n) begin
      st = SRun;
    end
    // The QREQn synchronizer of the model (reset to high).
    if (!rst_n) begin
      sy1 = 1'b1;
      sy2 = 1'b1;
    end else begin
      sy2 = sy1;
      sy1 = smp_qreq;
    end
    if (in_reset) begin
      irq_s2 = irq_s1;
      irq_s1 = irq_lines;
      drive_flags();
    end else env_step(e);
    // A trigger raised at the edge that closed the gates (the front end's last edge).
    if (entered_idle && pf_trig) held_trig++;
    // The reset-open flop of the power controller clears at the first edge after the release.
    if (rst_n) rst_open_m = 0;
  endtask

  // Q-Channel requests and releases at random times through the agent's command queue;
  // sometimes a wake is aimed at the cycle the synchronized request reaches the sequencer.
  time t_edge;  // time of the last edge
  int unsigned race_at;
  logic qreq_prev;
  task automatic sched_requests();
    wk_qreq_cmd_t c;
    if (!rst_n) return;
    if (qreq_prev && !qreq_n) begin
      req_pending = 0;
      case (rnd(
          8
      ))
        0, 1, 2: race_at = 3;  // wake rises in the cycle the request reaches the sequencer
        3: race_at = 2 + rnd(3);  // one cycle before or after
        default: race_at = 0;
      endcase
    end
    qreq_prev = qreq_n;
    if (race_at != 0) begin
      race_at--;
      if (race_at == 0) begin
        swp_cnt = 2 + rnd(20);
        // Usually with a write-back still on AXI (bus interface busy).
        if (!chance(4) && bus_until < cyc + 40) bus_until = cyc + 5 + rnd(35);
        near_races++;
      end
    end
    if (qreq_n && qaccept_n && !qdeny && !req_pending && !rel_pending) begin
      c.want  = 1;
      c.delay = chance(3) ? rnd(8) : rnd(400);
      qreq_cmd_q.push_back(c);
      req_pending = 1;
    end
    if (!qaccept_n && !qreq_n && !rel_pending) begin
      c.want  = 0;
      c.delay = chance(4) ? 0 : rnd(300);
      qreq_cmd_q.push_back(c);
      rel_pending = 1;
    end
    if (qreq_n && qaccept_n) rel_pending = 0;
    // Wakes, halt requests and debug mode aimed at the waiting states.
    if (swp_cnt == 0 && (st == SStop || st == SClean || st == SQuiet) && chance(60))
      swp_cnt = 1 + rnd(30);
    if (hrq_cnt == 0 && (st == SStop || st == SClean || st == SQuiet) && chance(200))
      hrq_cnt = 1 + rnd(30);
    if (hlt_cnt == 0 && (st == SStop || st == SClean || st == SQuiet || st == SRun) && chance(400))
      hlt_cnt = 1 + rnd(60);
  endtask

  // Resets at random times, aimed at each state in turn (the least-reset state first).
  task automatic sched_reset();
    if (in_reset) begin
      if (rst_left != 0) rst_left--;
      else begin
        #3 rst_n = 1'b1;
        in_reset = 0;
        env_reset();
        irq_s1 = irq_lines;
        irq_s2 = irq_lines;
        drive_flags();
        qreq_prev = 1'b1;
        rst_gap   = 3000 + rnd(6000);
      end
      return;
    end
    if (rst_gap != 0) begin
      rst_gap--;
      if (rst_gap == 0) begin
        rst_target = SRun;
        for (int s = 0; s < SNum; s++)
        if (resets_in[s] < resets_in[rst_target]) rst_target = st_e'(s);
        rst_wait = 0;
      end
      return;
    end
    rst_wait++;
    if (st == rst_target || rst_wait > 40000) begin
      resets_in[st]++;
      in_reset = 1;
      rst_left = 1 + rnd(3);
      #(1 + rnd(6)) rst_n = 1'b0;
      rst_open_m = 1;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", ncycles)) ncycles = 400000;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = 0;
    if (!$value$plusargs("max_err=%d", max_err)) max_err = 10;
    void'($urandom(seed));
    $display("[tb_pmu] seed %0d, %0d cycles", seed, ncycles);
    errors = 0;
    cyc = 0;
    foreach (trans[i, j]) trans[i][j] = 0;
    foreach (resets_in[i]) resets_in[i] = 0;
    foreach (visits[i]) visits[i] = 0;
    foreach (last_edges[i]) last_edges[i] = 0;
    foreach (irq_hold[i]) irq_hold[i] = 0;
    idle_cycles = 0;
    idle_edges = 0;
    stopped_cycles = 0;
    stopped_edges = 0;
    races = 0;
    near_races = 0;
    accepts = 0;
    denies = 0;
    wake_req_denied = 0;
    halt_req_denied = 0;
    halt_wakes = 0;
    long_cleans = 0;
    races_bus = 0;
    sba_quiet = 0;
    sba_stopped = 0;
    held_trig = 0;
    smp_hold = 0;
    amb_clean_seen = 0;
    amb_clean = 0;
    race_at = 0;
    qreq_prev = 1'b1;
    irq_lines = '0;
    dclean_done = 1'b0;
    st = SRun;
    nst = SRun;
    sy1 = 1'b1;
    sy2 = 1'b1;
    exp_valid = 0;
    smp_req = 0;
    smp_stop = 0;
    smp_wake = 0;
    smp_deny = 0;
    smp_qreq = 1'b1;
    env_reset();
    drive_flags();
    in_reset = 1;
    rst_left = 2;
    rst_gap = 0;
    rst_n = 1'b0;
    rst_open_m = 1;
    #1;
    forever begin
      @(posedge clk);
      t_edge = $time;
      #1;
      cyc++;
      core_cycle = cyc;
      post_edge();
      sched_requests();
      drive_flags();
      sched_reset();
      // 1 ns before the next edge (a reset may have taken up to 7 ns of the cycle).
      #(t_edge + Period - 1 - $time);
      pre_edge();
      if (cyc >= ncycles) break;
    end
    report();
    $finish;
  end

  `include "wk_pmu_tb_report.svh"

endmodule
