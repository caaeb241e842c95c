// wk_bpu_backend: behavioural back end. Blocks arrive from decode in order. On the correct path
// the speculative oracle gives every instruction's outcome, and the first instruction whose
// outcome differs from the block's (corrected) prediction mispredicts; everything after it is
// the wrong path until that mispredict is sent. Wrong-path blocks get random outcomes and
// sometimes a mispredict of their own. Each cycle: at most one resolution (wk_br_update_t),
// in-order commit of up to COMMIT_W completed instructions (wk_ftq_commit_t), and random flushes
// (wk_flush_t) that restart at the next uncommitted instruction or at a function entry.
class wk_bpu_backend;
  wk_bpu_prog              prog;
  wk_rng                   rng;
  wk_bpu_oracle            spec;
  wk_bpu_oracle            arch;
  wk_bpu_scoreboard        sb;
  wk_bpu_tb_block          blk                                                          [$];
  bit                      waiting;  // a correct-path mispredict is not yet sent
  logic             [63:0] exp_start;  // start PC of the next correct-path block
  logic             [63:0] exp_first;  // its first instruction
  longint unsigned         last_commit;
  longint unsigned         last_flush;
  // Knobs
  bit                      enable;
  int unsigned             p_commit;  // percent of cycles with a commit attempt
  int unsigned             res_min;
  int unsigned             res_max;
  int unsigned             cmp_max;
  int unsigned             pm_flush;  // per mille of cycles
  int unsigned             p_trap;  // percent of flushes that go to a function entry
  int unsigned             p_b2b;  // percent: a flush right after a flush
  int unsigned             p_wp_misp;  // percent of wrong-path branches that mispredict
  int unsigned             p_oldest;  // percent: resolve the oldest ready branch
  int unsigned             p_flush_misp;  // percent: a flush with a planned mispredict
  // Forced flush (phase entry)
  bit                      force_flush;
  logic             [63:0] force_pc;
  // Event counts
  int unsigned             n_resolve;
  int unsigned             n_misp;
  int unsigned             n_misp_wp;
  int unsigned             n_misp_lost;
  int unsigned             n_flush;
  int unsigned             n_trap;
  int unsigned             n_b2b;
  int unsigned             n_commit_ops;
  int unsigned             n_partial;
  int unsigned             n_ret_misp;
  int unsigned             n_misp_rvc_call;
  int unsigned             n_blocks_true;
  int unsigned             n_blocks_wrong;

  function new(wk_bpu_prog p, wk_rng r, wk_bpu_scoreboard s, longint unsigned seed);
    prog = p;
    rng = r;
    sb = s;
    spec = new(p, seed);
    arch = new(p, seed);
    enable = 0;
    p_commit = 100;
    res_min = 2;
    res_max = 2;
    cmp_max = 1;
    pm_flush = 0;
    p_trap = 0;
    p_b2b = 0;
    p_wp_misp = 0;
    p_oldest = 100;
    p_flush_misp = 0;
    force_flush = 0;
    reset(p.main_entry, 0);
  endfunction

  function void reset(logic [63:0] boot, longint unsigned cyc);
    blk.delete();
    arch.reset(boot);
    spec.copy(arch);
    waiting = 0;
    exp_start = boot;
    exp_first = boot;
    last_commit = cyc;
    last_flush = 0;
  endfunction

  function void schedule(wk_bpu_tb_block b, longint unsigned cyc);
    foreach (b.ops[i]) begin
      b.ops[i].complete_at = cyc + rng.range(1, cmp_max);
      b.ops[i].resolve_at  = cyc + rng.range(res_min, res_max);
    end
  endfunction

  // A block leaves decode (not killed in that cycle). Its resteer, if any, is applied.
  function void accept(wk_bpu_tb_block b, longint unsigned cyc);
    bit ex_taken;
    logic [63:0] ex_next;
    int div;
    bit rs_v;
    rs_v = b.rs.btb_write && !b.rs.btb_inval;
    if (b.has_resteer)
      b.correct(rs_v, b.rs.br_type, b.rs.br_off, b.rs_rvc, b.rs.taken && rs_v, b.rs.pc);
    if (!waiting) begin
      b.true_path = 1;
      n_blocks_true++;
      if (b.req.start_pc != exp_start)
        tb_error($sformatf(
                 "block %0d starts at %h, the correct path continues at %h %s",
                 b.req.ftq_idx,
                 b.req.start_pc,
                 exp_start,
                 "(block lost, duplicated or wrong successor)"
                 ));
      if (b.ops.size() > 0 && b.ops[0].pc != exp_first)
        tb_error(
            $sformatf(
            "block %h: first instruction %h, expected %h", b.req.start_pc, b.ops[0].pc, exp_first));
      // The block's predicted exit after decode
      if (b.has_resteer) begin
        ex_taken = b.rs.taken && rs_v;
        ex_next  = b.rs.pc;
      end else if (b.req.pred_taken) begin
        ex_taken = 1;
        ex_next  = b.req.pred_target;
      end else begin
        ex_taken = 0;
        ex_next  = tb_region_next(b.req.start_pc);
      end
      div = -1;
      foreach (b.ops[i]) begin
        bit t;
        logic [63:0] n;
        bit pt;
        logic [63:0] pn;
        spec.exec(b.ops[i].insn, b.ops[i].pc, t, n);
        b.ops[i].taken = t;
        b.ops[i].next = n;
        pt = (i == b.ops.size() - 1) ? ex_taken : 0;
        pn = (i == b.ops.size() - 1) ? ex_next : b.ops[i].pc + 64'(b.ops[i].size);
        if (t != pt || (t && n != pn)) begin
          div = i;
          break;
        end
      end
      if (div >= 0) begin
        while (b.ops.size() > div + 1) void'(b.ops.pop_back());
        b.ops[div].misp = 1;
        if (!b.ops[div].resolvable)
          tb_error($sformatf("testbench: divergence at a non-branch at %h", b.ops[div].pc));
        waiting   = 1;
        exp_start = b.ops[div].next;
        exp_first = b.ops[div].next;
      end else if (b.ops.size() == 0 || ex_taken) begin
        exp_start = ex_next;
        exp_first = ex_next;
      end else begin
        exp_start = b.has_resteer ? b.rs.pc : ex_next;
        exp_first = b.ops[$].pc + 64'(b.ops[$].size);
      end
    end else begin
      n_blocks_wrong++;
      foreach (b.ops[i]) begin
        if (b.ops[i].resolvable) begin
          b.ops[i].taken = rng.chance(50);
          b.ops[i].next  = b.ops[i].taken ? prog.random_pc() : b.ops[i].pc + 64'(b.ops[i].size);
          if (rng.chance(p_wp_misp)) begin
            b.ops[i].misp = 1;
            while (b.ops.size() > i + 1) void'(b.ops.pop_back());
            break;
          end
        end
      end
    end
    schedule(b, cyc);
    blk.push_back(b);
  endfunction

  // Plans the resolution, commit and flush of cycle cyc into dr. Returns 1 when the planned
  // redirect (flush or mispredict) kills everything in the front end.
  function bit plan(longint unsigned cyc, wk_bpu_tb_drv dr);
    int rb;
    int ro;
    int unsigned nready;
    int unsigned n;
    int last_b;
    bit last_end;
    bit do_flush;
    bit misp;
    logic [63:0] fpc;
    wk_bpu_tb_block rblk;
    wk_bpu_tb_op rop;
    dr.br_update = '0;
    dr.commit = '0;
    dr.flush = '0;
    if (!enable) return 0;
    // ---- Resolution: the oldest ready branch, or a random ready one
    rb = -1;
    ro = -1;
    nready = 0;
    foreach (blk[b]) begin
      foreach (blk[b].ops[i]) begin
        wk_bpu_tb_op op;
        op = blk[b].ops[i];
        if (op.resolvable && !op.resolved && op.resolve_at <= cyc) begin
          nready++;
          if (rb < 0 || !rng.chance(p_oldest) && rng.chance(100 / nready)) begin
            rb = b;
            ro = i;
          end
        end
      end
    end
    misp = 0;
    if (rb >= 0) begin
      wk_bpu_tb_op op;
      op = blk[rb].ops[ro];
      rblk = blk[rb];
      rop = op;
      op.resolved = 1;
      op.resolved_at = cyc;
      misp = op.misp;
      dr.br_update.valid = 1'b1;
      dr.br_update.mispredict = op.misp;
      dr.br_update.br_tag = wk_br_tag_t'(rng.next());
      dr.br_update.rob_ptr = wk_rob_ptr_t'(rng.next());
      dr.br_update.ftq_idx = blk[rb].req.ftq_idx;
      dr.br_update.pc_off = op.pc[4:1];
      dr.br_update.br_type = op.kind;
      dr.br_update.br_rvc = op.size == 2;
      dr.br_update.taken = op.taken;
      dr.br_update.target = op.next;
      n_resolve++;
    end
    // ---- Commit: in order, completed instructions of the correct path
    n = rng.chance(p_commit) ? rng.range(1, CommitW) : 0;
    last_b = -1;
    last_end = 0;
    for (int b = 0; b < blk.size() && n > 0; b++) begin
      bit stop;
      stop = 0;
      if (!blk[b].true_path) break;
      while (n > 0 && blk[b].n_committed < blk[b].ops.size()) begin
        wk_bpu_tb_op op;
        bit t;
        logic [63:0] nx;
        op = blk[b].ops[blk[b].n_committed];
        if (op.complete_at > cyc || (op.resolvable && (!op.resolved || op.resolved_at >= cyc)))
        begin
          stop = 1;
          break;
        end
        arch.exec(op.insn, op.pc, t, nx);
        if (t != op.taken || nx != op.next)
          tb_error($sformatf(
                   "testbench: commit of %h gives %0d %h, decode gave %0d %h",
                   op.pc,
                   t,
                   nx,
                   op.taken,
                   op.next
                   ));
        blk[b].n_committed++;
        n--;
        n_commit_ops++;
        last_b   = b;
        last_end = blk[b].n_committed == blk[b].ops.size();
      end
      if (stop) break;
    end
    if (last_b >= 0) begin
      dr.commit.valid = 1'b1;
      dr.commit.ftq_idx = blk[last_b].req.ftq_idx;
      dr.commit.block_end = last_end;
      if (!last_end) n_partial++;
      repeat (last_b + (last_end ? 1 : 0)) sb.completed(blk.pop_front());
      last_commit = cyc;
    end
    // ---- Flush
    do_flush = force_flush;
    if (!do_flush) begin
      do_flush = rng.range(0, 999) < pm_flush || (last_flush + 1 == cyc && rng.chance(p_b2b)) ||
          (misp && rng.chance(p_flush_misp));
      if (last_flush + 1 == cyc && do_flush) n_b2b++;
    end
    if (do_flush) begin
      if (force_flush) begin
        fpc = force_pc;
        arch.stack.delete();
        arch.next_pc = fpc;
        force_flush  = 0;
        n_trap++;
      end else if (rng.chance(p_trap)) begin
        fpc = prog.random_entry();
        arch.stack.delete();
        arch.next_pc = fpc;
        n_trap++;
      end else begin
        fpc = arch.next_pc;
      end
      dr.flush.valid = 1'b1;
      dr.flush.kind = rng.chance(50) ? FLUSH_REPLAY : FLUSH_TRAP;
      dr.flush.pc = fpc;
      n_flush++;
      if (misp) n_misp_lost++;
      last_flush = cyc;
      blk.delete();
      spec.copy(arch);
      waiting   = 0;
      exp_start = fpc;
      exp_first = fpc;
      return 1;
    end
    // ---- A mispredict kills the younger blocks; a correct-path one ends the wrong path
    if (misp) begin
      n_misp++;
      if (rop.kind == BR_RET) n_ret_misp++;
      if (rop.kind == BR_ICALL && rop.size == 2) n_misp_rvc_call++;
      if (!rblk.true_path) n_misp_wp++;
      rblk.correct(1, rop.kind, rop.pc[4:1], rop.size == 2, rop.taken, rop.next);
      // Commits of this cycle may have removed older blocks: find the block again
      while (blk.size() > 0 && blk[$] != rblk) void'(blk.pop_back());
      if (blk.size() == 0) tb_error("testbench: mispredicted block not held");
      while (rblk.ops.size() > 0 && rblk.ops[$] != rop) void'(rblk.ops.pop_back());
      if (rblk.true_path) waiting = 0;
      return 1;
    end
    return 0;
  endfunction

  // The back end holds the block being resteered in this cycle: none of its younger blocks.
  function bit hung(longint unsigned cyc);
    return enable && cyc - last_commit > 4000;
  endfunction
endclass
