// tb_iq: unit test of wk_issue_queue against a reference scheduler (see the issue-unit
// section of the microarchitecture, verification). The integer (three ports), memory (with
// the store-data port) and FP (three operands) instances of the configuration run side by side
// on shared wakeup buses, as in the issue unit. Each cycle the environment drives the inputs
// (dispatch with busy-table readiness, wakeups, load resolution, resolutions and flushes,
// blocks); after they settle, every issue port's valid, op, source tags and speculation bit,
// the free counts and the empty flags are compared with the models. Directed phases measure
// the throughput figures; random phases, a reset under traffic and a final drain follow.
// Any mismatch, a lost op, a missed figure or a missing scenario fails the test.
module tb_iq;

  import wk_pkg::*;
  import wk_cfg_pkg::*;
  import wk_isu_pkg::*;
  import wk_iq_tb_pkg::*;

  localparam int unsigned IntFreeW = $clog2(IQ_INT_ENTRIES + 1);
  localparam int unsigned MemFreeW = $clog2(IQ_MEM_ENTRIES + 1);
  localparam int unsigned FpFreeW = $clog2(IQ_FP_ENTRIES + 1);
  localparam wk_fu_mask_t [2:0] IntPortFu = {
    port_classes(Q_INT, 2), port_classes(Q_INT, 1), port_classes(Q_INT, 0)
  };
  localparam wk_fu_mask_t [0:0] MemPortFu = {port_classes(Q_MEM, 0)};
  localparam wk_fu_mask_t [0:0] FpPortFu = {port_classes(Q_FP, 0)};
  localparam int unsigned DrainLimit = 3000;  // cycles to empty every queue after dispatch
  localparam int unsigned MaxErrors = 5;

  // ---- Shared inputs
  logic                                              clk;
  logic                                              rst_n;
  wk_uop_t        [DECODE_W-1:0]                     dis_uop;
  wk_isu_tag_t    [DECODE_W-1:0][  OPS_MAX-1:0]      dis_tag;
  logic           [DECODE_W-1:0][  OPS_MAX-1:0]      dis_ready;
  wk_shadow_t     [DECODE_W-1:0][  OPS_MAX-1:0]      dis_shadow;
  logic           [      NQ-1:0][ DECODE_W-1:0]      dis_valid;
  wk_isu_wakeup_t [  WAKE_N-1:0]                     wakeup;
  logic                                              ld_cancel;
  wk_br_update_t                                     br_update;
  logic                                              flush;
  wk_fu_mask_t    [      NQ-1:0][PORTS_MAX-1:0]      block;
  // ---- Outputs, per queue and port
  logic           [IntFreeW-1:0]                     int_free;
  logic           [MemFreeW-1:0]                     mem_free;
  logic           [ FpFreeW-1:0]                     fp_free;
  logic           [      NQ-1:0]                     empty;
  logic           [      NQ-1:0][PORTS_MAX-1:0]      iss_valid;
  wk_exec_uop_t   [      NQ-1:0][PORTS_MAX-1:0]      iss_uop;
  wk_isu_tag_t    [      NQ-1:0][PORTS_MAX-1:0][2:0] iss_tag;
  logic           [      NQ-1:0][PORTS_MAX-1:0]      iss_spec;
  logic           [      NQ-1:0]                     std_valid;
  wk_exec_uop_t   [      NQ-1:0]                     std_uop;
  wk_isu_tag_t    [      NQ-1:0]                     std_tag;
  logic           [      NQ-1:0]                     std_spec;

  // Unused port positions of the one-port queues read as zero.
  assign iss_valid[Q_MEM][2:1] = '0;
  assign iss_uop[Q_MEM][2:1] = '0;
  assign iss_tag[Q_MEM][2:1] = '0;
  assign iss_spec[Q_MEM][2:1] = '0;
  assign iss_valid[Q_FP][2:1] = '0;
  assign iss_uop[Q_FP][2:1] = '0;
  assign iss_tag[Q_FP][2:1] = '0;
  assign iss_spec[Q_FP][2:1] = '0;

  wk_issue_queue #(
      .ENTRIES (IQ_INT_ENTRIES),
      .PORTS   (INT_PORTS),
      .OPERANDS(INT_OPERANDS),
      .DIS_W   (DECODE_W),
      .HAS_STD (1'b0),
      .PORT_FU (IntPortFu)
  ) u_int_iq (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .dis_valid_i (dis_valid[Q_INT]),
      .dis_uop_i   (dis_uop),
      .dis_tag_i   (dis_tag),
      .dis_ready_i (dis_ready),
      .dis_shadow_i(dis_shadow),
      .free_o      (int_free),
      .empty_o     (empty[Q_INT]),
      .wakeup_i    (wakeup),
      .ld_cancel_i (ld_cancel),
      .br_update_i (br_update),
      .flush_i     (flush),
      .port_block_i(block[Q_INT]),
      .rob_head_i  ('0),
      .iss_valid_o (iss_valid[Q_INT]),
      .iss_uop_o   (iss_uop[Q_INT]),
      .iss_tag_o   (iss_tag[Q_INT]),
      .iss_spec_o  (iss_spec[Q_INT]),
      .std_valid_o (std_valid[Q_INT]),
      .std_uop_o   (std_uop[Q_INT]),
      .std_tag_o   (std_tag[Q_INT]),
      .std_spec_o  (std_spec[Q_INT])
  );

  wk_issue_queue #(
      .ENTRIES (IQ_MEM_ENTRIES),
      .PORTS   (1),
      .OPERANDS(MEM_OPERANDS),
      .DIS_W   (DECODE_W),
      .HAS_STD (1'b1),
      .PORT_FU (MemPortFu)
  ) u_mem_iq (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .dis_valid_i (dis_valid[Q_MEM]),
      .dis_uop_i   (dis_uop),
      .dis_tag_i   (dis_tag),
      .dis_ready_i (dis_ready),
      .dis_shadow_i(dis_shadow),
      .free_o      (mem_free),
      .empty_o     (empty[Q_MEM]),
      .wakeup_i    (wakeup),
      .ld_cancel_i (ld_cancel),
      .br_update_i (br_update),
      .flush_i     (flush),
      .port_block_i(block[Q_MEM][0:0]),
      .rob_head_i  ('0),
      .iss_valid_o (iss_valid[Q_MEM][0:0]),
      .iss_uop_o   (iss_uop[Q_MEM][0:0]),
      .iss_tag_o   (iss_tag[Q_MEM][0:0]),
      .iss_spec_o  (iss_spec[Q_MEM][0:0]),
      .std_valid_o (std_valid[Q_MEM]),
      .std_uop_o   (std_uop[Q_MEM]),
      .std_tag_o   (std_tag[Q_MEM]),
      .std_spec_o  (std_spec[Q_MEM])
  );

  wk_issue_queue #(
      .ENTRIES (IQ_FP_ENTRIES),
      .PORTS   (1),
      .OPERANDS(FP_OPERANDS),
      .DIS_W   (DECODE_W),
      .HAS_STD (1'b0),
      .PORT_FU (FpPortFu)
  ) u_fp_iq (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .dis_valid_i (dis_valid[Q_FP]),
      .dis_uop_i   (dis_uop),
      .dis_tag_i   (dis_tag),
      .dis_ready_i (dis_ready),
      .dis_shadow_i(dis_shadow),
      .free_o      (fp_free),
      .empty_o     (empty[Q_FP]),
      .wakeup_i    (wakeup),
      .ld_cancel_i (ld_cancel),
      .br_update_i (br_update),
      .flush_i     (flush),
      .port_block_i(block[Q_FP][0:0]),
      .rob_head_i  ('0),
      .iss_valid_o (iss_valid[Q_FP][0:0]),
      .iss_uop_o   (iss_uop[Q_FP][0:0]),
      .iss_tag_o   (iss_tag[Q_FP][0:0]),
      .iss_spec_o  (iss_spec[Q_FP][0:0]),
      .std_valid_o (std_valid[Q_FP]),
      .std_uop_o   (std_uop[Q_FP]),
      .std_tag_o   (std_tag[Q_FP]),
      .std_spec_o  (std_spec[Q_FP])
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---- Models and environment
  wk_iq_ref_queue  model    [NQ];
  wk_iq_tb_busy    busy;
  wk_iq_tb_env     env;
  wk_iq_tb_stim    stim;
  wk_iq_tb_figures figs;
  int unsigned     cycle;
  int unsigned     errors;
  bit              in_reset;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, msg);
    if (errors >= MaxErrors) $fatal(1, "tb_iq: FAIL (%0d errors)", errors);
  endfunction

  function automatic int unsigned free_of(int unsigned q);
    if (q == Q_INT) return 32'(int_free);
    if (q == Q_MEM) return 32'(mem_free);
    return 32'(fp_free);
  endfunction

  // One issue output against the model: valid, identity, payload fields, tags, spec
  function automatic void check_issue(int unsigned q, string port, bit dut_valid, wk_exec_uop_t u,
                                      wk_isu_tag_t tags[OPS_MAX], bit spec, bit exp_valid,
                                      wk_iq_tb_op exp, bit exp_spec, wk_iq_tb_cycle_t cyc,
                                      int unsigned operands);
    wk_br_mask_t care;
    if (dut_valid != exp_valid) begin
      fail($sformatf(
           "queue %0d %s: issue %0b, model %0b (model op: %s, design op id %0d)",
           q,
           port,
           dut_valid,
           exp_valid,
           (exp != null) ? exp.str() : "none",
           u.imm
           ));
      return;
    end
    if (!dut_valid) return;
    if (u.imm != exp.id) begin
      fail($sformatf("queue %0d %s: issued op id %0d, model %s", q, port, u.imm, exp.str()));
      return;
    end
    care = '1;
    if (cyc.br.valid) care[cyc.br.br_tag] = 1'b0;
    if ((u.op != exp.uop.op) || (u.fu != exp.uop.fu) || (u.rd_we != exp.uop.rd_we) ||
        (u.rd_fp != exp.uop.rd_fp) || (u.rd_we && (u.pdst != exp.uop.pdst)) ||
        (u.rob_ptr != exp.uop.rob_ptr) || (u.rs2_used != exp.uop.rs2_used) ||
        (u.br_alloc != exp.uop.br_alloc) || (u.br_alloc && (u.br_tag != exp.uop.br_tag)) ||
        ((u.br_mask & care) != (exp.mask & care))) begin
      fail($sformatf(
           "queue %0d %s: payload of %s wrong (op %s pdst %0d mask %b)",
           q,
           port,
           exp.str(),
           u.op.name(),
           u.pdst,
           u.br_mask
           ));
    end
    for (int unsigned o = 0; o < operands; o++) begin
      if (tags[o] != exp.tag[o]) begin
        fail($sformatf(
             "queue %0d %s: %s source %0d tag %0d:%0d, expected %0d:%0d",
             q,
             port,
             exp.str(),
             o,
             tags[o].fp,
             tags[o].preg,
             exp.tag[o].fp,
             exp.tag[o].preg
             ));
      end
    end
    if (spec != exp_spec) begin
      fail($sformatf(
           "queue %0d %s: %s speculation bit %0b, expected %0b", q, port, exp.str(), spec, exp_spec
           ));
    end
  endfunction

  function automatic void check_outputs(wk_iq_tb_cycle_t cyc);
    for (int unsigned q = 0; q < NQ; q++) begin
      wk_iq_ref_queue m;
      m = model[q];
      for (int unsigned p = 0; p < m.ports; p++) begin
        wk_isu_tag_t t[OPS_MAX];
        for (int unsigned o = 0; o < OPS_MAX; o++) t[o] = iss_tag[q][p][o];
        check_issue(q, $sformatf("port %0d", p), iss_valid[q][p], iss_uop[q][p], t, iss_spec[q][p],
                    m.iss_valid[p], m.iss_op[p], m.iss_spec[p], cyc, m.operands);
      end
      if (m.has_std) begin
        wk_isu_tag_t t [OPS_MAX];
        wk_iq_tb_op  e;
        e = m.std_op;
        t[0] = std_tag[q];
        t[1] = '0;
        t[2] = '0;
        check_issue(q, "store-data port", std_valid[q], std_uop[q], t, std_spec[q], m.std_valid, e,
                    m.std_spec, cyc, 0);
        if (std_valid[q] && m.std_valid && (std_tag[q] != e.tag[OPD_RS2])) begin
          fail($sformatf(
               "store-data port: %s data tag %0d:%0d", e.str(), std_tag[q].fp, std_tag[q].preg));
        end
      end else if (std_valid[q]) begin
        fail($sformatf("queue %0d without a store-data port issues store data", q));
      end
      if (empty[q] != (m.count() == 0)) begin
        fail($sformatf("queue %0d empty flag %0b with %0d ops held", q, empty[q], m.count()));
      end
    end
  endfunction

  // Drive the inputs of one cycle: dispatch slots (junk in the slots not taken), the rest.
  function automatic void drive(wk_iq_tb_cycle_t cyc, wk_iq_tb_op g[$]);
    for (int unsigned k = 0; k < DECODE_W; k++) begin
      for (int unsigned q = 0; q < NQ; q++) dis_valid[q][k] = 1'b0;
      if (k < g.size()) begin
        dis_uop[k] = g[k].uop;
        dis_valid[g[k].q][k] = 1'b1;
        for (int unsigned o = 0; o < OPS_MAX; o++) begin
          dis_tag[k][o] = g[k].tag[o];
          dis_ready[k][o] = g[k].dis_ready[o];
          dis_shadow[k][o] = g[k].dis_shadow[o];
        end
      end else begin
        dis_uop[k] = $bits(
            wk_uop_t
        )'({
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        });
        dis_tag[k] = $bits(dis_tag[k])'({$urandom(), $urandom()});
        dis_ready[k] = $bits(dis_ready[k])'($urandom());
        dis_shadow[k] = $bits(dis_shadow[k])'($urandom());
      end
    end
    for (int unsigned b = 0; b < WAKE_N; b++) wakeup[b] = cyc.wake[b];
    ld_cancel = cyc.cancel;
    br_update = cyc.br;
    flush = cyc.flush;
    for (int unsigned q = 0; q < NQ; q++) begin
      for (int unsigned p = 0; p < PORTS_MAX; p++) block[q][p] = cyc.block[q][p];
    end
  endfunction

  task automatic run_cycle();
    wk_iq_tb_cycle_t cyc;
    wk_iq_tb_op g[$];
    wk_iq_tb_op gq[NQ][$];
    int unsigned free[NQ];
    int unsigned held;
    @(posedge clk);
    #1;
    env.plan(cycle, cyc);
    for (int unsigned q = 0; q < NQ; q++) begin
      free[q] = free_of(q);
      if (free[q] != model[q].free_q) begin
        fail($sformatf("queue %0d free count %0d, model %0d", q, free[q], model[q].free_q));
        free[q] = model[q].free_q;
      end
    end
    held = model[Q_INT].count() + (env.idle() ? 0 : 1);
    stim.group(cycle, cyc, free, held, g);
    busy.dispatch_ready(g, cyc);
    foreach (g[k]) gq[g[k].q].push_back(g[k]);
    drive(cyc, g);
    #2;
    for (int unsigned q = 0; q < NQ; q++) model[q].evaluate(cyc);
    check_outputs(cyc);
    for (int unsigned q = 0; q < NQ; q++) model[q].update(cyc, cycle, gq[q]);
    busy.update(g, cyc);
    env.advance(cycle, cyc, model);
    stim.advance(cyc, env);
    stim.release_regs(model, env, busy);
    cycle++;
  endtask

  function automatic void reset_models();
    for (int unsigned q = 0; q < NQ; q++) model[q].reset();
    busy.reset();
    env.reset();
    stim.reset();
  endfunction

  // Asynchronous reset in the middle of a cycle, held for three edges.
  function automatic void do_reset_inputs();
    wk_iq_tb_cycle_t idle_cyc;
    wk_iq_tb_op none[$];
    idle_cyc.cancel = 1'b0;
    idle_cyc.cancel_fp = 1'b0;
    idle_cyc.cancel_pdst = '0;
    idle_cyc.br = '0;
    idle_cyc.flush = 1'b0;
    for (int unsigned b = 0; b < WAKE_N; b++) idle_cyc.wake[b] = '0;
    for (int unsigned q = 0; q < NQ; q++) begin
      for (int unsigned p = 0; p < PORTS_MAX; p++) idle_cyc.block[q][p] = '0;
    end
    drive(idle_cyc, none);
  endfunction

  task automatic do_reset();
    @(posedge clk);
    #3;
    rst_n = 1'b0;
    do_reset_inputs();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    reset_models();
  endtask

  function automatic wk_iq_tb_phase_t base_phase(string name, int unsigned mode,
                                                 int unsigned cycles);
    wk_iq_tb_phase_t p;
    p.name = name;
    p.mode = mode;
    p.cycles = cycles;
    p.p_slot = 100;
    p.w_int = 60;
    p.w_mem = 28;
    p.w_fp = 12;
    p.p_recent = 50;
    p.p_hit = 100;
    p.p_late0 = 0;
    p.late_max = 4;
    p.div_min = 0;
    p.div_max = 8;
    p.p_resolve = 100;
    p.p_mispredict = 0;
    p.pm_flush = 0;
    p.pm_block = 0;
    p.p_free = 100;
    return p;
  endfunction

  task automatic run_phase(wk_iq_tb_phase_t p);
    int unsigned i0;
    i0 = model[Q_INT].n_issue + model[Q_MEM].n_issue + model[Q_FP].n_issue;
    $display("tb_iq: phase %s, %0d cycles", p.name, p.cycles);
    stim.start_phase(p);
    env.ph = p;
    env.force_hit = (p.p_hit == 100);
    repeat (p.cycles) run_cycle();
    $display("tb_iq:   %0d issues",
             model[Q_INT].n_issue + model[Q_MEM].n_issue + model[Q_FP].n_issue - i0);
  endtask

  // No new ops and no kills until every queue and the environment are empty.
  task automatic drain(string after);
    wk_iq_tb_phase_t p;
    int unsigned n;
    p = base_phase({"drain after ", after}, MODE_IDLE, 0);
    p.p_hit = env.ph.p_hit;
    p.late_max = env.ph.late_max;
    p.div_max = env.ph.div_max;
    p.div_min = env.ph.div_min;
    stim.ph = p;
    env.ph = p;
    n = 0;
    while ((model[Q_INT].count() + model[Q_MEM].count() + model[Q_FP].count() != 0) ||
           !env.idle()) begin
      run_cycle();
      n++;
      if (n > DrainLimit) begin
        fail($sformatf(
             "%0d ops still queued %0d cycles after dispatch stopped (%s)",
             model[Q_INT].count() + model[Q_MEM].count() + model[Q_FP].count(),
             n,
             after
             ));
        $fatal(1, "tb_iq: FAIL (lost issue or deadlock)");
      end
    end
    repeat (3) run_cycle();
  endtask

  function automatic void check_ops();
    int unsigned lost;
    int unsigned dup;
    lost = 0;
    dup  = 0;
    foreach (stim.all_ops[i]) begin
      wk_iq_tb_op op;
      op = stim.all_ops[i];
      if (op.alive && !op.done) begin
        lost++;
        if (lost <= 3) fail($sformatf("%s never completed its issue", op.str()));
      end
      if (op.done && (op.issues != op.replays + 1)) begin
        dup++;
        if (dup <= 3) begin
          fail($sformatf("%s issued %0d times with %0d replays", op.str(), op.issues, op.replays));
        end
      end
    end
    $display("tb_iq: %0d ops dispatched, %0d lost, %0d with extra issues", stim.all_ops.size(),
             lost, dup);
  endfunction

  // Every scenario the test is meant to reach was reached at least once.
  function automatic void check_scenarios();
    int unsigned v[string];
    v["load cancels"] = env.n_cancel;
    v["load hits"] = env.n_hit;
    v["late wakeups in the M3 cycle"] = env.n_late0;
    v["mispredicts"] = env.n_mispredict;
    v["resolutions"] = env.n_resolve;
    v["flushes"] = env.n_flush;
    v["RR cancels"] = env.n_rr_cancel;
    v["divides"] = env.n_div;
    v["multiplies"] = env.n_mul;
    v["FP divides"] = env.n_fdiv;
    v["same-group sources"] = busy.n_group_dep;
    v["sources woken at dispatch"] = busy.n_dis_wake;
    v["dispatch in a resolution cycle"] = stim.n_dis_resolve;
    for (int unsigned q = 0; q < NQ; q++) begin
      v[$sformatf("q%0d spec issues", q)] = model[q].n_spec_issue;
      v[$sformatf("q%0d replays", q)] = model[q].n_replay;
      v[$sformatf("q%0d cancels at select", q)] = model[q].n_cancel_at_select;
      v[$sformatf("q%0d entries killed", q)] = model[q].n_kill_entry;
      v[$sformatf("q%0d blocked requests", q)] = model[q].n_blocked;
      v[$sformatf("q%0d full", q)] = model[q].n_full;
    end
    v["integer multi-issue cycles"] = model[Q_INT].n_multi_issue;
    v["store-data withdrawn for sfence.vma"] = model[Q_MEM].n_withdraw;
    v["both halves in one cycle"] = model[Q_MEM].n_both_halves;
    foreach (v[k]) begin
      $display("tb_iq: scenario %-40s %0d", k, v[k]);
      if (v[k] == 0) fail($sformatf("scenario not reached: %s", k));
    end
  endfunction

  initial begin
    wk_iq_tb_phase_t p;
    errors = 0;
    cycle = 0;
    model[Q_INT] = new(Q_INT, IQ_INT_ENTRIES, INT_PORTS, INT_OPERANDS, 1'b0);
    model[Q_MEM] = new(Q_MEM, IQ_MEM_ENTRIES, 1, MEM_OPERANDS, 1'b1);
    model[Q_FP] = new(Q_FP, IQ_FP_ENTRIES, 1, FP_OPERANDS, 1'b0);
    busy = new();
    env = new();
    stim = new();
    figs = new();
    $display("tb_iq: configuration %s, queues %0d/%0d/%0d, dispatch %0d", CFG_NAME, IQ_INT_ENTRIES,
             IQ_MEM_ENTRIES, IQ_FP_ENTRIES, DECODE_W);
    rst_n = 1'b0;
    do_reset_inputs();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Throughput figures
    run_phase(base_phase("independent", MODE_INDEP, 400));
    drain("independent");
    figs.indep(stim.phase_ops);
    run_phase(base_phase("chain", MODE_CHAIN, 300));
    drain("chain");
    figs.chain(stim.phase_ops);
    p = base_phase("burst", MODE_BURST, 400);
    p.div_min = 12;
    p.div_max = 12;
    run_phase(p);
    drain("burst");
    figs.burst(stim.phase_ops, stim.bursts);
    run_phase(base_phase("load-use", MODE_LOADUSE, 200));
    drain("load-use");
    figs.load_use(stim.phase_ops);

    // Random traffic
    p = base_phase("mixed", MODE_RANDOM, 15000);
    p.p_slot = 85;
    p.p_hit = 70;
    p.p_late0 = 20;
    p.late_max = 8;
    p.div_max = 20;
    p.p_resolve = 30;
    p.p_mispredict = 20;
    p.pm_flush = 2;
    p.pm_block = 20;
    p.p_free = 30;
    run_phase(p);
    p.name = "dense dependences, many misses";
    p.cycles = 8000;
    p.p_recent = 90;
    p.p_hit = 40;
    p.w_int = 40;
    p.w_mem = 50;
    p.w_fp = 10;
    run_phase(p);
    do_reset();
    p.name = "kill storm after a reset";
    p.cycles = 6000;
    p.p_recent = 60;
    p.p_hit = 60;
    p.p_resolve = 60;
    p.p_mispredict = 60;
    p.pm_flush = 10;
    run_phase(p);
    p.name = "full queues";
    p.cycles = 6000;
    p.p_slot = 100;
    p.p_hit = 85;
    p.p_mispredict = 10;
    p.pm_flush = 1;
    p.p_free = 60;
    p.w_int = 55;
    p.w_mem = 30;
    p.w_fp = 15;
    run_phase(p);
    drain("random traffic");

    check_ops();
    check_scenarios();
    if (errors != 0 || figs.fails != 0) begin
      $fatal(1, "tb_iq: FAIL (%0d errors, %0d figures missed)", errors, figs.fails);
    end
    $display("tb_iq: PASS (%0d cycles)", cycle);
    $finish;
  end

  // A watchdog: the test never runs away.
  initial begin
    #(10 * 200000);
    $fatal(1, "tb_iq: FAIL (time-out)");
  end

endmodule
