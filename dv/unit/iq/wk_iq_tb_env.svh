// wk_iq_tb_env: the rest of the issue unit around the three queues, as the issue-unit section
// describes it, so that the queues see the wakeups, cancels and blocks of a real core. It holds
// the RR and EX1 registers of every port, the load tracker (M1 to M3), the multiplier tracker,
// a divider with random latency and its bus-1 slot, an LSU that sends late wakeups (cancelled
// loads, LR, SC, AMOs), an FPU and FP divider on bus 5, and the branch unit's resolutions.
// plan() gives the inputs of a cycle; advance() applies the edge from the issues of the cycle.
class wk_iq_tb_env;
  wk_iq_tb_phase_t ph;
  // Integer ports
  wk_iq_tb_op      rr           [PORTS_MAX];
  bit              rr_spec      [PORTS_MAX];
  wk_iq_tb_op      x1           [PORTS_MAX];
  // Memory port and load tracker
  wk_iq_tb_op      mrr;
  bit              mrr_spec;
  wk_iq_tb_op      m1;
  wk_iq_tb_op      m2;
  wk_iq_tb_op      m3;
  // FP port
  wk_iq_tb_op      frr;
  bit              frr_spec;
  wk_iq_tb_op      f1;
  // Multiplier tracker and divider
  wk_iq_tb_op      mul_trk;
  wk_iq_tb_op      div_op;
  int unsigned     div_left;
  bit              div_req;
  wk_iq_tb_op      div_wake;
  wk_iq_tb_op      fdiv_op;
  int unsigned     fdiv_left;
  // Late wakeups (bus 4 from the LSU, bus 5 from the FPU), one per cycle each, and the branches
  // past EX1 waiting for their resolution
  wk_iq_tb_op      lsu_q        [        $];
  int unsigned     lsu_due      [        $];
  wk_iq_tb_op      fpu_q        [        $];
  int unsigned     fpu_due      [        $];
  wk_iq_tb_op      br_q         [        $];
  int unsigned     br_due       [        $];
  // Decisions of plan() for the current cycle
  bit              force_hit;
  bit              m3_late0;
  int              lsu_sent;
  int              fpu_sent;
  int              br_sel;
  bit              div_gnt;
  // Event counts
  int unsigned     n_cancel;
  int unsigned     n_hit;
  int unsigned     n_late0;
  int unsigned     n_resolve;
  int unsigned     n_mispredict;
  int unsigned     n_flush;
  int unsigned     n_rr_cancel;
  int unsigned     n_div;
  int unsigned     n_mul;
  int unsigned     n_fdiv;

  function new();
    n_cancel = 0;
    n_hit = 0;
    n_late0 = 0;
    n_resolve = 0;
    n_mispredict = 0;
    n_flush = 0;
    n_rr_cancel = 0;
    n_div = 0;
    n_mul = 0;
    n_fdiv = 0;
    force_hit = 1'b0;
    reset();
  endfunction

  function void reset();
    for (int unsigned p = 0; p < PORTS_MAX; p++) begin
      rr[p] = null;
      rr_spec[p] = 1'b0;
      x1[p] = null;
    end
    mrr = null;
    mrr_spec = 1'b0;
    m1 = null;
    m2 = null;
    m3 = null;
    frr = null;
    frr_spec = 1'b0;
    f1 = null;
    mul_trk = null;
    div_op = null;
    div_left = 0;
    div_req = 1'b0;
    div_wake = null;
    fdiv_op = null;
    fdiv_left = 0;
    lsu_q.delete();
    lsu_due.delete();
    fpu_q.delete();
    fpu_due.delete();
    br_q.delete();
    br_due.delete();
  endfunction

  static function bit is_fu(wk_iq_tb_op op, wk_fu_e fu);
    return (op != null) && (op.uop.fu == fu);
  endfunction

  static function wk_isu_wakeup_t wake_of(wk_iq_tb_op op, wk_shadow_t shadow);
    wk_isu_wakeup_t w;
    w.valid = (op != null) && op.uop.rd_we;
    w.fp = (op != null) ? op.uop.rd_fp : 1'b0;
    w.pdst = (op != null) ? op.uop.pdst : '0;
    w.shadow = shadow;
    if (!w.valid) w = '0;
    return w;
  endfunction

  static function int first_due(int unsigned due[$], int unsigned c);
    foreach (due[i]) if (due[i] <= c) return i;
    return -1;
  endfunction

  // Inputs of cycle c from the state as it stands.
  function void plan(int unsigned c, output wk_iq_tb_cycle_t cyc);
    bit alu1;
    bit x1_mul;
    int unsigned sources;
    cyc.br = '0;
    cyc.flush = 1'b0;
    cyc.cancel = 1'b0;
    cyc.cancel_fp = 1'b0;
    cyc.cancel_pdst = '0;
    for (int unsigned b = 0; b < WAKE_N; b++) cyc.wake[b] = '0;
    // Recovery: at most one resolution, of a branch that has been through EX1
    br_sel = -1;
    if ((br_q.size() > 0) && (br_due[0] <= c) && ($urandom_range(99) < ph.p_resolve)) begin
      br_sel = 0;
      cyc.br.valid = 1'b1;
      cyc.br.mispredict = $urandom_range(99) < ph.p_mispredict;
      cyc.br.br_tag = br_q[0].uop.br_tag;
      cyc.br.rob_ptr = br_q[0].uop.rob_ptr;
      n_resolve++;
      if (cyc.br.mispredict) n_mispredict++;
    end
    if ($urandom_range(999) < ph.pm_flush) begin
      cyc.flush = 1'b1;
      n_flush++;
    end
    // Wakeup buses 0 to 2: RR registers as they stand, with their speculation bit
    alu1 = is_fu(rr[1], FU_ALU) && rr[1].uop.rd_we;
    cyc.wake[WAKE_P0] = wake_of(rr[0], {1'b0, rr_spec[0]});
    cyc.wake[WAKE_P2] = wake_of(rr[2], {1'b0, rr_spec[2]});
    sources = 32'(alu1) + 32'(mul_trk != null) + 32'(div_wake != null);
    if (sources > 1) $fatal(1, "tb_iq environment: two sources on wakeup bus 1");
    if (alu1) cyc.wake[WAKE_P1] = wake_of(rr[1], {1'b0, rr_spec[1]});
    if (mul_trk != null) cyc.wake[WAKE_P1] = wake_of(mul_trk, '0);
    if (div_wake != null) cyc.wake[WAKE_P1] = wake_of(div_wake, '0);
    // Bus 3: the load in M2, for a hit
    cyc.wake[WAKE_LD] = wake_of(m2, 2'b10);
    // Load resolution of the load in M3
    m3_late0 = 1'b0;
    if (m3 != null) begin
      bit hit;
      hit = force_hit || ($urandom_range(99) < ph.p_hit);
      cyc.cancel = !hit;
      cyc.cancel_fp = m3.uop.rd_fp;
      cyc.cancel_pdst = m3.uop.pdst;
      if (hit) n_hit++;
      else n_cancel++;
    end
    // Bus 4: an LSU wakeup that is due, else the late wakeup of a load missing now
    lsu_sent = first_due(lsu_due, c);
    if (lsu_sent >= 0) begin
      cyc.wake[WAKE_LSU] = wake_of(lsu_q[lsu_sent], '0);
    end else if (cyc.cancel && !m3.killed_by(cyc) && ($urandom_range(99) < ph.p_late0)) begin
      m3_late0 = 1'b1;
      n_late0++;
      cyc.wake[WAKE_LSU] = wake_of(m3, '0);
    end
    fpu_sent = first_due(fpu_due, c);
    if (fpu_sent >= 0) cyc.wake[WAKE_FPU] = wake_of(fpu_q[fpu_sent], '0);
    // Blocks of the issue-unit section, then rare random ones
    x1_mul  = is_fu(x1[1], FU_MUL);
    div_gnt = div_req && !x1_mul;
    for (int unsigned q = 0; q < NQ; q++) begin
      for (int unsigned p = 0; p < PORTS_MAX; p++) begin
        cyc.block[q][p] = '0;
        if (ph.pm_block > 0) begin
          for (int unsigned f = 0; f < FU_N; f++) begin
            if (port_classes(q, p) [f] && ($urandom_range(999) < ph.pm_block)) begin
              cyc.block[q][p][f] = 1'b1;
            end
          end
        end
      end
    end
    if (x1_mul || div_gnt) cyc.block[Q_INT][1][FU_ALU] = 1'b1;
    if (div_req) cyc.block[Q_INT][1][FU_MUL] = 1'b1;
    if ((div_op != null) || is_fu(rr[1], FU_DIV) || is_fu(x1[1], FU_DIV)) begin
      cyc.block[Q_INT][1][FU_DIV] = 1'b1;
    end
    if ((fdiv_op != null) || is_fu(frr, FU_FDIV) || is_fu(f1, FU_FDIV)) begin
      cyc.block[Q_FP][0][FU_FDIV] = 1'b1;
    end
  endfunction

  // An op leaves a stage register for the next: not killed, and not cancelled in RR
  static function bit pass(wk_iq_tb_op op, bit spec, wk_iq_tb_cycle_t cyc);
    return (op != null) && !op.killed_by(cyc) && !(spec && cyc.cancel);
  endfunction

  function bit alive_here(wk_iq_tb_op op, wk_iq_tb_cycle_t cyc);
    return (op != null) && !op.killed_by(cyc);
  endfunction

  function void push_lsu(wk_iq_tb_op op, int unsigned due);
    lsu_q.push_back(op);
    lsu_due.push_back(due);
  endfunction

  function void push_fpu(wk_iq_tb_op op, int unsigned due);
    fpu_q.push_back(op);
    fpu_due.push_back(due);
  endfunction

  // The edge that ends cycle c.
  function void advance(int unsigned c, wk_iq_tb_cycle_t cyc, wk_iq_ref_queue m[NQ]);
    wk_iq_tb_op mul_n;
    wk_iq_tb_op div_new;
    wk_iq_tb_op div_wake_n;
    wk_iq_tb_op m1_n;
    wk_iq_tb_op m2_n;
    wk_iq_tb_op m3_n;
    wk_iq_tb_op fdiv_new;
    // Sent wakeups and the resolution leave their lists; killed entries go too.
    if (lsu_sent >= 0) begin
      lsu_q.delete(lsu_sent);
      lsu_due.delete(lsu_sent);
    end
    if (fpu_sent >= 0) begin
      fpu_q.delete(fpu_sent);
      fpu_due.delete(fpu_sent);
    end
    if (br_sel >= 0) begin
      br_q.delete(br_sel);
      br_due.delete(br_sel);
    end
    for (int i = lsu_q.size() - 1; i >= 0; i--) begin
      if (lsu_q[i].killed_by(cyc)) begin
        lsu_q.delete(i);
        lsu_due.delete(i);
      end
    end
    for (int i = fpu_q.size() - 1; i >= 0; i--) begin
      if (fpu_q[i].killed_by(cyc)) begin
        fpu_q.delete(i);
        fpu_due.delete(i);
      end
    end
    for (int i = br_q.size() - 1; i >= 0; i--) begin
      if (br_q[i].killed_by(cyc)) begin
        br_q.delete(i);
        br_due.delete(i);
      end
    end
    // EX1 of the integer ports
    mul_n   = null;
    div_new = null;
    if (alive_here(x1[1], cyc)) begin
      if (is_fu(x1[1], FU_MUL) && x1[1].uop.rd_we) mul_n = x1[1];
      if (is_fu(x1[1], FU_MUL)) n_mul++;
      if (is_fu(x1[1], FU_DIV)) div_new = x1[1];
    end
    if (alive_here(x1[2], cyc) && x1[2].uop.br_alloc) begin
      br_q.push_back(x1[2]);
      br_due.push_back(c + 1 + $urandom_range(3));
    end
    // Divider: counts, asks for the bus-1 slot, wakes the cycle after the grant
    div_wake_n = null;
    if (div_op != null) begin
      if (div_op.killed_by(cyc)) begin
        div_op  = null;
        div_req = 1'b0;
      end else if (div_gnt) begin
        if (div_op.uop.rd_we) div_wake_n = div_op;
        div_op  = null;
        div_req = 1'b0;
      end else if (!div_req) begin
        if (div_left == 0) div_req = 1'b1;
        else div_left--;
      end
    end
    if (div_new != null) begin
      if (div_op != null) $fatal(1, "tb_iq environment: a second divide reached the divider");
      div_op   = div_new;
      div_left = ph.div_min + $urandom_range(ph.div_max - ph.div_min);
      div_req  = 1'b0;
      n_div++;
    end
    mul_trk  = mul_n;
    div_wake = div_wake_n;
    for (int unsigned p = 0; p < PORTS_MAX; p++) begin
      if ((rr[p] != null) && rr_spec[p] && cyc.cancel && !rr[p].killed_by(cyc)) n_rr_cancel++;
      x1[p] = pass(rr[p], rr_spec[p], cyc) ? rr[p] : null;
      rr[p] = m[Q_INT].iss_valid[p] ? m[Q_INT].iss_op[p] : null;
      rr_spec[p] = m[Q_INT].iss_spec[p];
    end
    // Memory port: M3 resolution, the tracker, M1, RR
    if (alive_here(m3, cyc) && cyc.cancel && !m3_late0) begin
      push_lsu(m3, c + 1 + $urandom_range(ph.late_max - 1));
    end
    m3_n = alive_here(m2, cyc) ? m2 : null;
    m2_n = null;
    if (alive_here(m1, cyc)) begin
      if (spec_load(m1.uop.op) && m1.uop.rd_we) m2_n = m1;
      else if (m1.uop.rd_we) push_lsu(m1, c + 1 + $urandom_range(ph.late_max - 1));
    end
    if ((mrr != null) && mrr_spec && cyc.cancel && !mrr.killed_by(cyc)) n_rr_cancel++;
    m1_n = pass(mrr, mrr_spec, cyc) ? mrr : null;
    mrr = m[Q_MEM].iss_valid[0] ? m[Q_MEM].iss_op[0] : null;
    mrr_spec = m[Q_MEM].iss_spec[0];
    m1 = m1_n;
    m2 = m2_n;
    m3 = m3_n;
    // FP port: F1 into the FPU or the FP divider
    fdiv_new = null;
    if (alive_here(f1, cyc)) begin
      if (is_fu(f1, FU_FPU) && f1.uop.rd_we) push_fpu(f1, c + 1 + $urandom_range(2));
      if (is_fu(f1, FU_FDIV)) fdiv_new = f1;
    end
    if (fdiv_op != null) begin
      if (fdiv_op.killed_by(cyc)) begin
        fdiv_op = null;
      end else if (fdiv_left == 0) begin
        if (fdiv_op.uop.rd_we) push_fpu(fdiv_op, c + 1);
        fdiv_op = null;
      end else begin
        fdiv_left--;
      end
    end
    if (fdiv_new != null) begin
      if (fdiv_op != null) $fatal(1, "tb_iq environment: a second FP divide reached the unit");
      fdiv_op   = fdiv_new;
      fdiv_left = 2 + $urandom_range(10);
      n_fdiv++;
    end
    if ((frr != null) && frr_spec && cyc.cancel && !frr.killed_by(cyc)) n_rr_cancel++;
    f1 = pass(frr, frr_spec, cyc) ? frr : null;
    frr = m[Q_FP].iss_valid[0] ? m[Q_FP].iss_op[0] : null;
    frr_spec = m[Q_FP].iss_spec[0];
  endfunction

  // The environment holds op (in a stage, a tracker, a unit or a list)
  function bit holds_op(wk_iq_tb_op op);
    for (int unsigned p = 0; p < PORTS_MAX; p++) if ((rr[p] == op) || (x1[p] == op)) return 1'b1;
    if ((mrr == op) || (m1 == op) || (m2 == op) || (m3 == op)) return 1'b1;
    if ((frr == op) || (f1 == op) || (fdiv_op == op)) return 1'b1;
    if ((mul_trk == op) || (div_op == op) || (div_wake == op)) return 1'b1;
    foreach (lsu_q[i]) if (lsu_q[i] == op) return 1'b1;
    foreach (fpu_q[i]) if (fpu_q[i] == op) return 1'b1;
    foreach (br_q[i]) if (br_q[i] == op) return 1'b1;
    return 1'b0;
  endfunction

  function bit idle();
    for (int unsigned p = 0; p < PORTS_MAX; p++) if ((rr[p] != null) || (x1[p] != null)) return 0;
    if ((mrr != null) || (m1 != null) || (m2 != null) || (m3 != null)) return 1'b0;
    if ((frr != null) || (f1 != null) || (fdiv_op != null)) return 1'b0;
    if ((mul_trk != null) || (div_op != null) || (div_wake != null)) return 1'b0;
    return (lsu_q.size() == 0) && (fpu_q.size() == 0) && (br_q.size() == 0);
  endfunction
endclass
