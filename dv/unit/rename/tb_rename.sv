// tb_rename: unit test of wk_rename and wk_dispatch together (see the rename-and-dispatch
// section of the microarchitecture, unit test). Phases of random traffic with different knobs:
// mixed, dense dependencies, register and checkpoint starvation, mispredict and flush storms,
// serialize ops, back-pressure, full throughput, and a reset under traffic; then a drain, a
// final flush and the end-of-run checks. Each cycle: the rename model checks the group renamed
// in the cycle before and the design's free counts and held checkpoints, the back end plans
// commits, a resolution and a flush, and after the inputs settle the ready and the dispatch are
// checked against the models. Any error fails the test.
module tb_rename;

  import wk_pkg::*;
  import wk_cfg_pkg::*;
  import wk_ren_tb_pkg::*;

  localparam int unsigned RobCntW = $clog2(ROB_ENTRIES + 1);
  localparam int unsigned IqIntCntW = $clog2(IQ_INT_ENTRIES + 1);
  localparam int unsigned IqMemCntW = $clog2(IQ_MEM_ENTRIES + 1);
  localparam int unsigned IqFpCntW = $clog2(IQ_FP_ENTRIES + 1);
  localparam int unsigned LqCntW = $clog2(LQ_ENTRIES + 1);
  localparam int unsigned SqCntW = $clog2(SQ_ENTRIES + 1);
  localparam int unsigned ThroughputPermille = 970;  // of DECODE_W ops per cycle

  // ---- Design under test
  logic                          clk;
  logic                          rst_n;
  logic          [ DECODE_W-1:0] dec_ren_valid;
  wk_uop_t       [ DECODE_W-1:0] dec_ren_uop;
  logic                          ren_dec_ready;
  logic          [ DECODE_W-1:0] ren_dis_valid;
  wk_uop_t       [ DECODE_W-1:0] ren_dis_uop;
  logic                          dis_ren_ready;
  wk_br_update_t                 br_update;
  wk_flush_t                     flush;
  wk_commit_t    [ COMMIT_W-1:0] commit;
  wk_rob_ptr_t                   rob_tail;
  logic          [  RobCntW-1:0] rob_free;
  logic                          rob_empty;
  logic          [ DECODE_W-1:0] dis_rob_valid;
  wk_uop_t       [ DECODE_W-1:0] dis_rob_uop;
  logic          [IqIntCntW-1:0] iq_free_int;
  logic          [IqMemCntW-1:0] iq_free_mem;
  logic          [ IqFpCntW-1:0] iq_free_fp;
  logic          [ DECODE_W-1:0] dis_isu_valid;
  wk_uop_t       [ DECODE_W-1:0] dis_isu_uop;
  wk_lq_ptr_t                    lq_tail;
  wk_sq_ptr_t                    sq_tail;
  logic          [   LqCntW-1:0] lq_free;
  logic          [   SqCntW-1:0] sq_free;
  logic          [ DECODE_W-1:0] dis_lsu_valid;
  wk_uop_t       [ DECODE_W-1:0] dis_lsu_uop;

  wk_rename u_ren (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .dec_ren_valid_i (dec_ren_valid),
      .dec_ren_uop_i   (dec_ren_uop),
      .ren_dec_ready_o (ren_dec_ready),
      .ren_dis_valid_o (ren_dis_valid),
      .ren_dis_uop_o   (ren_dis_uop),
      .dis_ren_ready_i (dis_ren_ready),
      .exu_br_update_i (br_update),
      .rob_flush_i     (flush),
      .rob_ren_commit_i(commit)
  );

  wk_dispatch u_dis (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ren_dis_valid_i   (ren_dis_valid),
      .ren_dis_uop_i     (ren_dis_uop),
      .dis_ren_ready_o   (dis_ren_ready),
      .rob_dis_tail_i    (rob_tail),
      .rob_dis_free_i    (rob_free),
      .rob_dis_empty_i   (rob_empty),
      .dis_rob_valid_o   (dis_rob_valid),
      .dis_rob_uop_o     (dis_rob_uop),
      .isu_dis_free_int_i(iq_free_int),
      .isu_dis_free_mem_i(iq_free_mem),
      .isu_dis_free_fp_i (iq_free_fp),
      .dis_isu_valid_o   (dis_isu_valid),
      .dis_isu_uop_o     (dis_isu_uop),
      .lsu_dis_lq_tail_i (lq_tail),
      .lsu_dis_sq_tail_i (sq_tail),
      .lsu_dis_lq_free_i (lq_free),
      .lsu_dis_sq_free_i (sq_free),
      .dis_lsu_valid_o   (dis_lsu_valid),
      .dis_lsu_uop_o     (dis_lsu_uop),
      .exu_br_update_i   (br_update),
      .rob_flush_i       (flush),
      .pmu_dis_stop_i    (1'b0)
  );

  // ---- Models and test state
  wk_ren_ref_model ref_m;
  wk_ren_dis_model dis_m;
  wk_ren_backend   be;
  wk_ren_stim      stim;
  wk_ren_phase_t   ph;

  int unsigned     errors;
  int unsigned     cycle;
  bit              grp_valid;  // a group is offered to rename
  wk_uop_t         grp                                                                 [DECODE_W];
  int unsigned     grp_n;
  bit              fired_prev;  // a group was renamed at the last edge
  wk_uop_t         fired_grp                                                           [DECODE_W];
  int unsigned     fired_n;
  bit              offer;  // phases offer groups; the drain does not
  bit              force_flush;
  bit              force_resolve;

  // Scenario counts
  int unsigned     n_stall_int;
  int unsigned     n_stall_fp;
  int unsigned     n_stall_ckpt;
  int unsigned     n_partial;
  int unsigned     n_serialize;
  int unsigned     n_mispredict;
  int unsigned     n_flush;
  int unsigned     n_resolve;
  int unsigned     n_resolve_on_fire;
  int unsigned     n_resolve_held;  // a resolution whose bit is in a waiting op's mask
  int unsigned     n_dispatched;
  int unsigned     n_resets;

  function automatic void error(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic logic [DECODE_W-1:0] low_mask(int unsigned n);
    logic [DECODE_W-1:0] m = '0;
    for (int unsigned k = 0; k < n; k++) m[k] = 1'b1;
    return m;
  endfunction

  // ---- Checks of the design's state against the model (registered values)
  task automatic check_state();
    if (int'(u_ren.int_free_count) != ref_m.int_free_count()) begin
      error($sformatf(
            "integer free count %0d, model %0d", u_ren.int_free_count, ref_m.int_free_count()));
    end
    if (int'(u_ren.fp_free_count) != ref_m.fp_free_count()) begin
      error($sformatf("FP free count %0d, model %0d", u_ren.fp_free_count, ref_m.fp_free_count()));
    end
    if (u_ren.ckpt_held != ref_m.held_mask()) begin
      error($sformatf("held checkpoints %b, model %b", u_ren.ckpt_held, ref_m.held_mask()));
    end
    if (ren_dis_valid[0] != (dis_m.pending.size() > 0)) begin
      error($sformatf(
            "output register valid %b with %0d ops waiting in the model",
            ren_dis_valid,
            dis_m.pending.size()
            ));
    end
  endtask

  // ---- One cycle
  task automatic run_cycle();
    wk_ren_op    commits    [$];
    wk_ren_op    br_op;
    wk_ren_op    sent       [$];
    bit          mis;
    bit          do_flush;
    bit          kill;
    bit          fire;
    bit          exp_ready;
    int unsigned n_int;
    int unsigned n_fp;
    int unsigned n_br;
    int unsigned n_exp;
    int unsigned v_rob_free;
    int unsigned v_int;
    int unsigned v_mem;
    int unsigned v_fp;
    int unsigned v_lq;
    int unsigned v_sq;
    bit          v_empty;
    wk_br_mask_t res_oh;
    int unsigned lq_before;
    int unsigned sq_before;

    // (A) After the edge: check the group renamed at the edge, then plan this cycle.
    if (fired_prev) begin
      wk_uop_t got[DECODE_W];
      wk_ren_op ops[$];
      for (int unsigned k = 0; k < DECODE_W; k++) got[k] = ren_dis_uop[k];
      if (ren_dis_valid != low_mask(fired_n)) begin
        error($sformatf("output valids %b for a group of %0d", ren_dis_valid, fired_n));
      end
      ref_m.rename_group(fired_grp, fired_n, got, ops);
      foreach (ops[i]) dis_m.pending.push_back(ops[i]);
      fired_prev = 1'b0;
    end
    check_state();

    be.tick(cycle);
    be.plan_commit(cycle, ph.p_commit == 100, commits);
    br_op = be.plan_resolve(cycle, force_resolve);
    mis = (br_op != null) && pct(ph.p_mispredict);
    do_flush = force_flush || ($urandom_range(999) < ph.pm_flush);

    for (int unsigned c = 0; c < COMMIT_W; c++) begin
      commit[c] = wk_commit_t'({$urandom(), $urandom(), $urandom()});
      commit[c].valid = 1'b0;
      if (c < commits.size()) begin
        commit[c].valid    = 1'b1;
        commit[c].rd_we    = commits[c].uop.rd_we;
        commit[c].rd_fp    = commits[c].uop.rd_fp;
        commit[c].ldst     = commits[c].uop.ldst;
        commit[c].pdst     = commits[c].uop.pdst;
        commit[c].old_pdst = commits[c].uop.old_pdst;
        commit[c].is_load  = commits[c].takes_lq;
        commit[c].is_store = commits[c].takes_sq;
        commit[c].br_alloc = commits[c].uop.br_alloc;
        commit[c].br_tag   = commits[c].uop.br_tag;
      end
    end
    br_update = wk_br_update_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    br_update.valid = 1'b0;
    br_update.mispredict = 1'b0;
    if (br_op != null) begin
      br_update.valid      = 1'b1;
      br_update.mispredict = mis;
      br_update.br_tag     = br_op.uop.br_tag;
      br_update.rob_ptr    = br_op.uop.rob_ptr;
      br_update.lq_ptr     = br_op.uop.lq_ptr;
      br_update.sq_ptr     = br_op.uop.sq_ptr;
    end
    flush = wk_flush_t'({$urandom(), $urandom(), $urandom()});
    flush.valid = do_flush;

    v_rob_free = be.rob_free();
    v_int = be.iq_free(IQ_INT);
    v_mem = be.iq_free(IQ_MEM);
    v_fp = be.iq_free(IQ_FP);
    v_lq = be.lq_free();
    v_sq = be.sq_free();
    v_empty = (be.rob.size() == 0);
    rob_free = RobCntW'(v_rob_free);
    iq_free_int = IqIntCntW'(v_int);
    iq_free_mem = IqMemCntW'(v_mem);
    iq_free_fp = IqFpCntW'(v_fp);
    lq_free = LqCntW'(v_lq);
    sq_free = SqCntW'(v_sq);
    rob_empty = v_empty;
    rob_tail = be.rob_tail;
    lq_tail = be.lq_tail;
    sq_tail = be.sq_tail;

    if (!grp_valid && offer && pct(ph.p_group)) begin
      stim.make_group(grp, grp_n);
      grp_valid = 1'b1;
    end
    for (int unsigned k = 0; k < DECODE_W; k++) begin
      dec_ren_uop[k]   = grp[k];
      dec_ren_valid[k] = grp_valid && (k < grp_n);
    end

    #1;
    // (B) Before the edge: ready and dispatch against the models.
    kill   = do_flush || mis;
    res_oh = '0;
    if (br_op != null) res_oh[br_op.uop.br_tag] = 1'b1;
    wk_ren_ref_model::needs(grp, grp_n, n_int, n_fp, n_br);
    exp_ready = !kill && (DECODE_W <= ref_m.int_free_count()) &&
        (DECODE_W <= ref_m.fp_free_count()) && (DECODE_W <= ref_m.ckpt_free_count()) &&
        (!ren_dis_valid[0] || dis_ren_ready);
    if (grp_valid) begin
      if (ren_dec_ready != exp_ready) begin
        error($sformatf(
              "ren_dec_ready %0d, expected %0d (needs %0d/%0d/%0d, free %0d/%0d/%0d)",
              ren_dec_ready,
              exp_ready,
              n_int,
              n_fp,
              n_br,
              ref_m.int_free_count(),
              ref_m.fp_free_count(),
              ref_m.ckpt_free_count()
              ));
      end
      if (!kill && (!ren_dis_valid[0] || dis_ren_ready)) begin
        if (n_int > ref_m.int_free_count()) n_stall_int++;
        if (n_fp > ref_m.fp_free_count()) n_stall_fp++;
        if (n_br > ref_m.ckpt_free_count()) n_stall_ckpt++;
      end
    end

    n_exp = dis_m.expect_count(kill, v_rob_free, v_empty, v_int, v_mem, v_fp, v_lq, v_sq);
    if (dis_rob_valid != low_mask(n_exp)) begin
      error($sformatf(
            "dispatch valids %b, expected %0d ops of %0d waiting",
            dis_rob_valid,
            n_exp,
            dis_m.pending.size()
            ));
    end
    if (dis_ren_ready != (n_exp == dis_m.pending.size())) begin
      error($sformatf(
            "dis_ren_ready %0d with %0d of %0d going", dis_ren_ready, n_exp, dis_m.pending.size()));
    end
    lq_before = 0;
    sq_before = 0;
    for (int unsigned k = 0; k < DECODE_W; k++) begin
      if (k < n_exp) begin
        wk_ren_op op = dis_m.pending[k];
        wk_uop_t  exp = op.uop;
        exp.rob_ptr = rob_inc(be.rob_tail, k);
        exp.lq_ptr  = lq_inc(be.lq_tail, lq_before);
        exp.sq_ptr  = sq_inc(be.sq_tail, sq_before);
        exp.br_mask = op.uop.br_mask & ~res_oh;
        lq_before += op.takes_lq;
        sq_before += op.takes_sq;
        if (dis_rob_uop[k] != exp) begin
          error($sformatf(
                {
                  "slot %0d dispatched wrong: rob %0d/%0d lq %0d/%0d sq %0d/%0d ",
                  "mask %b/%b pdst %0d/%0d"
                },
                k,
                dis_rob_uop[k].rob_ptr,
                exp.rob_ptr,
                dis_rob_uop[k].lq_ptr,
                exp.lq_ptr,
                dis_rob_uop[k].sq_ptr,
                exp.sq_ptr,
                dis_rob_uop[k].br_mask,
                exp.br_mask,
                dis_rob_uop[k].pdst,
                exp.pdst
                ));
        end
        if (dis_isu_uop[k] != dis_rob_uop[k] || dis_lsu_uop[k] != dis_rob_uop[k]) begin
          error($sformatf("slot %0d: the three uop ports differ", k));
        end
        if (dis_isu_valid[k] != (exp.iq != IQ_NONE)) error($sformatf("slot %0d: ISU valid", k));
        if (dis_lsu_valid[k] != (op.takes_lq || op.takes_sq)) begin
          error($sformatf("slot %0d: LSU valid", k));
        end
        op.uop = exp;
        sent.push_back(op);
        if (exp.serialize) n_serialize++;
      end else if (dis_isu_valid[k] || dis_lsu_valid[k]) begin
        error($sformatf("slot %0d: ISU or LSU valid without a ROB valid", k));
      end
    end
    if (n_exp > 0 && n_exp < dis_m.pending.size()) n_partial++;
    n_dispatched += n_exp;
    fire = grp_valid && ren_dec_ready;
    if (br_op != null && !do_flush) begin
      n_resolve++;
      if (fire) n_resolve_on_fire++;
      foreach (dis_m.pending[i]) begin
        if (dis_m.pending[i].uop.br_mask[br_op.uop.br_tag]) begin
          n_resolve_held++;
          break;
        end
      end
    end

    // The edge
    #1 clk = 1'b1;
    #4 clk = 1'b0;
    #4;

    // (C) What happened at the edge, in the order the specification gives.
    foreach (commits[i]) begin
      ref_m.commit(commits[i]);
      be.commit(commits[i]);
    end
    foreach (sent[i]) be.dispatch(sent[i]);
    dis_m.advance(n_exp, do_flush, v_empty);
    if (do_flush) begin
      n_flush++;
      ref_m.flush();
      be.flush();
      dis_m.pending.delete();
      grp_valid = 1'b0;
    end else if (br_op != null && mis) begin
      n_mispredict++;
      ref_m.mispredict(br_op);
      be.mispredict(br_op);
      dis_m.pending.delete();
      grp_valid = 1'b0;
    end else if (br_op != null) begin
      ref_m.resolve(br_op.uop.br_tag);
      br_op.resolved = 1'b1;
    end
    if (fire) begin
      fired_prev = 1'b1;
      fired_grp  = grp;
      fired_n    = grp_n;
      grp_valid  = 1'b0;
    end
    cycle++;
  endtask

  // ---- Reset (also under traffic): the design and every model start over
  task automatic apply_reset(int unsigned cycles);
    rst_n = 1'b0;
    dec_ren_valid = '0;
    commit = '0;
    br_update = '0;
    flush = '0;
    repeat (cycles) begin
      #5 clk = 1'b1;
      #5 clk = 1'b0;
    end
    ref_m.reset();
    be.reset();
    dis_m.reset();
    grp_valid = 1'b0;
    fired_prev = 1'b0;
    rst_n = 1'b1;
    n_resets++;
  endtask

  // ---- Phases
  function automatic wk_ren_phase_t mixed(string name, int unsigned cycles);
    wk_ren_phase_t p;
    p.name = name;
    p.cycles = cycles;
    p.p_group = 90;
    p.p_full_group = 80;
    p.reg_pool = 32;
    p.w_alu = 40;
    p.w_fp = 12;
    p.w_cross = 4;
    p.w_load = 12;
    p.w_store = 10;
    p.w_atomic = 2;
    p.w_branch = 10;
    p.w_jalr = 3;
    p.w_jal = 3;
    p.w_serialize = 1;
    p.w_none = 3;
    p.p_issue = 50;
    p.max_latency = 4;
    p.p_commit = 80;
    p.p_resolve = 40;
    p.p_mispredict = 15;
    p.pm_flush = 2;
    p.p_squeeze = 10;
    p.p_drain = 60;
    p.avoid_x0 = 1'b0;
    return p;
  endfunction

  task automatic run_phase(wk_ren_phase_t p, bit reset_midway);
    int unsigned start_dispatched = n_dispatched;
    int unsigned start_cycle = cycle;
    ph = p;
    be.ph = p;
    stim.ph = p;
    for (int unsigned i = 0; i < p.cycles; i++) begin
      if (reset_midway && i == p.cycles / 2) apply_reset(3);
      run_cycle();
    end
    $display("phase %-12s %6d cycles, %6d ops dispatched (%0d per mille of a cycle)", p.name,
             cycle - start_cycle, n_dispatched - start_dispatched,
             (n_dispatched - start_dispatched) * 1000 / (cycle - start_cycle));
  endtask

  // Throughput: after a drain, full groups of ALU ops, nothing full, commit every cycle.
  task automatic run_throughput();
    wk_ren_phase_t p = mixed("throughput", 2000);
    int unsigned   warm = 100;
    int unsigned   ops;
    drain();
    offer = 1'b1;
    force_resolve = 1'b0;
    p.p_group = 100;
    p.p_full_group = 100;
    p.w_fp = 0;
    p.w_cross = 0;
    p.w_load = 0;
    p.w_store = 0;
    p.w_atomic = 0;
    p.w_branch = 0;
    p.w_jalr = 0;
    p.w_jal = 0;
    p.w_serialize = 0;
    p.w_none = 0;
    p.p_issue = 100;
    p.max_latency = 1;
    p.p_commit = 100;
    p.p_resolve = 0;
    p.pm_flush = 0;
    p.p_squeeze = 0;
    ph = p;
    be.ph = p;
    stim.ph = p;
    for (int unsigned i = 0; i < warm; i++) run_cycle();
    ops = n_dispatched;
    for (int unsigned i = warm; i < p.cycles; i++) run_cycle();
    ops = n_dispatched - ops;
    $display("throughput: %0d ops in %0d cycles (%0d per mille of a cycle, target %0d ops)", ops,
             p.cycles - warm, ops * 1000 / (p.cycles - warm), DECODE_W);
    if (ops * 1000 < (p.cycles - warm) * DECODE_W * ThroughputPermille) begin
      error($sformatf(
            "dispatch throughput below %0d per mille of %0d per cycle", ThroughputPermille, DECODE_W
            ));
    end
  endtask

  // Drain: no new groups, every branch resolves correctly, everything commits.
  task automatic drain();
    wk_ren_phase_t p = mixed("drain", 0);
    int unsigned   limit = 5000;
    p.p_group = 0;
    p.p_issue = 100;
    p.max_latency = 1;
    p.p_commit = 100;
    p.p_resolve = 100;
    p.p_mispredict = 0;
    p.pm_flush = 0;
    p.p_squeeze = 0;
    p.p_drain = 100;
    ph = p;
    be.ph = p;
    stim.ph = p;
    offer = 1'b0;  // a group already offered stays until rename takes it
    force_resolve = 1'b1;
    while (limit > 0 && (be.rob.size() > 0 || dis_m.pending.size() > 0 || fired_prev ||
                         grp_valid)) begin
      run_cycle();
      limit--;
    end
    if (limit == 0) error("the pipeline did not drain");
  endtask

  // Drain, then a flush, then the end-of-run checks.
  task automatic drain_and_check();
    drain();
    force_flush = 1'b1;
    run_cycle();
    force_flush = 1'b0;
    repeat (2) run_cycle();
    final_checks();
  endtask

  // After the final flush: each free list holds exactly the registers outside the committed
  // map, every checkpoint is free, and the design's maps equal the model's.
  task automatic final_checks();
    bit seen_int[INT_PREGS];
    bit seen_fp[FP_PREGS];
    int unsigned idx;
    if (ref_m.int_free_count() != IntFree || ref_m.fp_free_count() != FpFree) begin
      error("model free counts after the final flush");
    end
    if (int'(u_ren.int_free_count) != IntFree || int'(u_ren.fp_free_count) != FpFree) begin
      error($sformatf(
            "free counts after the final flush: %0d of %0d, %0d of %0d",
            u_ren.int_free_count,
            IntFree,
            u_ren.fp_free_count,
            FpFree
            ));
    end
    if (u_ren.ckpt_held != '0) error("checkpoints held after the final flush");
    foreach (seen_int[r]) seen_int[r] = 1'b0;
    foreach (seen_fp[r]) seen_fp[r] = 1'b0;
    idx = int'(u_ren.u_int_freelist.head_q.idx);
    for (int unsigned i = 0; i < IntFree; i++) begin
      int unsigned r = int'(u_ren.u_int_freelist.fifo_q[idx]);
      if (r >= INT_PREGS || !ref_m.int_free[r] || seen_int[r]) begin
        error($sformatf("integer free list holds %0d (not free, or twice)", r));
      end else begin
        seen_int[r] = 1'b1;
      end
      idx = (idx == IntFree - 1) ? 0 : idx + 1;
    end
    idx = int'(u_ren.u_fp_freelist.head_q.idx);
    for (int unsigned i = 0; i < FpFree; i++) begin
      int unsigned r = int'(u_ren.u_fp_freelist.fifo_q[idx]);
      if (r >= FP_PREGS || !ref_m.fp_free[r] || seen_fp[r]) begin
        error($sformatf("FP free list holds %0d (not free, or twice)", r));
      end else begin
        seen_fp[r] = 1'b1;
      end
      idx = (idx == FpFree - 1) ? 0 : idx + 1;
    end
    for (int unsigned i = 1; i < 32; i++) begin
      if (u_ren.u_int_map.cmt_q[i] != ref_m.cmt_int[i] ||
          u_ren.u_int_map.spec_q[i] != ref_m.cmt_int[i]) begin
        error($sformatf("integer map entry %0d", i));
      end
    end
    for (int unsigned i = 0; i < 32; i++) begin
      if (u_ren.u_fp_map.cmt_q[i] != ref_m.cmt_fp[i] ||
          u_ren.u_fp_map.spec_q[i] != ref_m.cmt_fp[i]) begin
        error($sformatf("FP map entry %0d", i));
      end
    end
  endtask

  // A scenario the test must have produced
  function automatic void require(string what, int unsigned count);
    $display("  %-40s %0d", what, count);
    if (count == 0) error($sformatf("scenario not reached: %s", what));
  endfunction

  initial begin
    wk_ren_phase_t p;
    errors = 0;
    cycle = 0;
    clk = 1'b0;
    offer = 1'b1;
    force_flush = 1'b0;
    force_resolve = 1'b0;
    grp_valid = 1'b0;
    fired_prev = 1'b0;
    ref_m = new();
    dis_m = new();
    be = new();
    stim = new();
    ph = mixed("reset", 0);
    be.ph = ph;
    stim.ph = ph;
    $display("tb_rename: %s, DECODE_W %0d, %0d/%0d physical registers, %0d checkpoints", CFG_NAME,
             DECODE_W, INT_PREGS, FP_PREGS, BR_CHECKPOINTS);
    apply_reset(4);

    run_phase(mixed("mixed", 10000), 1'b0);

    p = mixed("dependent", 8000);
    p.reg_pool = 4;
    run_phase(p, 1'b0);

    p = mixed("int-starve", 6000);
    p.avoid_x0 = 1'b1;
    p.w_load = 0;
    p.w_atomic = 0;
    p.w_jal = 0;
    p.w_fp = 0;
    p.w_cross = 0;
    p.w_store = 0;
    p.w_branch = 0;
    p.w_jalr = 0;
    p.w_none = 0;
    p.w_serialize = 0;
    p.p_commit = 5;
    p.p_issue = 90;
    p.pm_flush = 1;
    run_phase(p, 1'b0);

    p = mixed("fp-starve", 6000);
    p.w_alu = 5;
    p.w_fp = 80;
    p.w_cross = 10;
    p.w_branch = 2;
    p.p_commit = 10;
    p.p_issue = 90;
    run_phase(p, 1'b0);

    p = mixed("branchy", 6000);
    p.w_branch = 50;
    p.w_jalr = 15;
    p.p_resolve = 8;
    p.p_mispredict = 10;
    run_phase(p, 1'b0);

    p = mixed("mispredict", 6000);
    p.w_branch = 30;
    p.p_resolve = 60;
    p.p_mispredict = 60;
    run_phase(p, 1'b0);

    p = mixed("flush", 6000);
    p.pm_flush = 30;
    run_phase(p, 1'b0);

    p = mixed("serialize", 6000);
    p.w_serialize = 15;
    p.w_atomic = 8;
    run_phase(p, 1'b0);

    p = mixed("backpressure", 6000);
    p.p_squeeze = 60;
    p.p_issue = 15;
    p.p_drain = 20;
    run_phase(p, 1'b0);

    run_throughput();

    run_phase(mixed("reset", 6000), 1'b1);

    drain_and_check();

    $display("tb_rename scenarios:");
    require("ops renamed", ref_m.n_renamed);
    require("ops dispatched", n_dispatched);
    require("sources from an older slot of the group", ref_m.n_group_deps);
    require("groups with several checkpoints", ref_m.n_multi_branch_groups);
    require("integer x0 destinations not renamed", ref_m.n_x0_forced);
    if (IntFree < ROB_ENTRIES + DECODE_W) begin
      require("stalls for integer registers", n_stall_int);
    end else begin
      $display("  %-40s %0d (the ROB fills first in this configuration)",
               "stalls for integer registers", n_stall_int);
    end
    require("stalls for FP registers", n_stall_fp);
    require("stalls for checkpoints", n_stall_ckpt);
    require("partial dispatches", n_partial);
    require("serialize ops dispatched", n_serialize);
    require("resolutions", n_resolve);
    require("resolutions in a rename cycle", n_resolve_on_fire);
    require("resolutions of a waiting op's mask bit", n_resolve_held);
    require("mispredicts", n_mispredict);
    require("flushes", n_flush);
    require("resets under traffic", n_resets - 1);

    errors += ref_m.errors + be.errors;
    if (errors != 0) $fatal(1, "tb_rename: FAILED, %0d errors", errors);
    $display("tb_rename: PASSED (%0d cycles)", cycle);
    $finish;
  end

endmodule
