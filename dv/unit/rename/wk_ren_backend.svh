// wk_ren_backend: the back end as dispatch sees it. A model ROB that completes and commits in
// order, issue-queue occupancy with random issue, LQ and SQ occupancy with their allocation
// pointers, and a branch unit that resolves issued checkpointed ops in any order, some of them
// mispredicted. It offers the registered counts, tails and empty flag of each cycle, at times
// lower than true (conservative), as the interfaces allow.
class wk_ren_backend;
  wk_ren_op rob[$];
  int unsigned iq_used[4];  // by wk_iq_e
  int unsigned lq_used;
  int unsigned sq_used;  // uncommitted stores and committed ones not yet drained
  int unsigned sq_undrained;
  wk_rob_ptr_t rob_tail;
  wk_lq_ptr_t lq_tail;
  wk_lq_ptr_t lq_head;  // oldest uncommitted load
  wk_sq_ptr_t sq_tail;
  wk_sq_ptr_t sq_cmt;  // one past the youngest committed store
  wk_ren_phase_t ph;
  int unsigned errors;

  function new();
    errors = 0;
    reset();
  endfunction

  function void reset();
    rob.delete();
    foreach (iq_used[q]) iq_used[q] = 0;
    lq_used = 0;
    sq_used = 0;
    sq_undrained = 0;
    rob_tail = '0;
    lq_tail = '0;
    lq_head = '0;
    sq_tail = '0;
    sq_cmt = '0;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 20) $display("ERROR back end: %s", msg);
  endfunction

  static function int unsigned iq_size(wk_iq_e q);
    case (q)
      IQ_INT:  return IQ_INT_ENTRIES;
      IQ_MEM:  return IQ_MEM_ENTRIES;
      IQ_FP:   return IQ_FP_ENTRIES;
      default: return 0;
    endcase
  endfunction

  // A reported count: the true one, or sometimes less
  function int unsigned squeeze(int unsigned true_count);
    if (true_count == 0 || !pct(ph.p_squeeze)) return true_count;
    return $urandom_range(true_count);
  endfunction

  function int unsigned rob_free();
    return squeeze(ROB_ENTRIES - rob.size());
  endfunction

  function int unsigned iq_free(wk_iq_e q);
    return squeeze(iq_size(q) - iq_used[q]);
  endfunction

  function int unsigned lq_free();
    return squeeze(LQ_ENTRIES - lq_used);
  endfunction

  function int unsigned sq_free();
    return squeeze(SQ_ENTRIES - sq_used);
  endfunction

  // Issue and store drain for this cycle (before the counts are offered)
  function void tick(int unsigned cycle);
    foreach (rob[i]) begin
      if (rob[i].in_iq && pct(ph.p_issue)) begin
        rob[i].in_iq   = 1'b0;
        rob[i].issued  = 1'b1;
        rob[i].done_at = cycle + $urandom_range(ph.max_latency, 1);
        iq_used[rob[i].uop.iq]--;
      end
    end
    if (sq_undrained > 0 && pct(ph.p_drain)) begin
      sq_undrained--;
      sq_used--;
    end
  endfunction

  function bit complete(wk_ren_op op, int unsigned cycle);
    if (op.uop.br_alloc) return op.resolved;
    return op.issued && (op.done_at <= cycle);
  endfunction

  // Ops the ROB commits in this cycle, oldest first
  function void plan_commit(int unsigned cycle, bit force_all, ref wk_ren_op commits[$]);
    int unsigned limit;
    commits.delete();
    if (!force_all && !pct(ph.p_commit)) return;
    limit = force_all ? COMMIT_W : $urandom_range(COMMIT_W, 1);
    foreach (rob[i]) begin
      if (commits.size() >= limit || !complete(rob[i], cycle)) break;
      commits.push_back(rob[i]);
    end
  endfunction

  // A checkpointed op for the branch unit to resolve in this cycle, or null
  function wk_ren_op plan_resolve(int unsigned cycle, bit force_resolve);
    wk_ren_op ready[$];
    if (!force_resolve && !pct(ph.p_resolve)) return null;
    foreach (rob[i]) begin
      if (rob[i].uop.br_alloc && !rob[i].resolved && rob[i].issued && rob[i].done_at <= cycle) begin
        ready.push_back(rob[i]);
      end
    end
    if (ready.size() == 0) return null;
    return ready[$urandom_range(ready.size()-1)];
  endfunction

  // At the edge, in this order: commits, dispatches, then recovery.
  function void commit(wk_ren_op op);
    if (rob.size() == 0 || rob[0] != op) begin
      error("commit is not the ROB head");
      return;
    end
    void'(rob.pop_front());
    if (op.takes_lq) begin
      lq_used--;
      lq_head = lq_inc(lq_head, 1);
    end
    if (op.takes_sq) begin
      sq_undrained++;
      sq_cmt = sq_inc(sq_cmt, 1);
    end
  endfunction

  function void dispatch(wk_ren_op op);
    rob.push_back(op);
    rob_tail = rob_inc(rob_tail, 1);
    if (op.uop.iq != IQ_NONE) begin
      op.in_iq = 1'b1;
      iq_used[op.uop.iq]++;
    end else begin
      op.issued  = 1'b1;
      op.done_at = 0;
    end
    if (op.takes_lq) begin
      lq_used++;
      lq_tail = lq_inc(lq_tail, 1);
    end
    if (op.takes_sq) begin
      sq_used++;
      sq_tail = sq_inc(sq_tail, 1);
    end
  endfunction

  function void drop(wk_ren_op op);
    if (op.in_iq) iq_used[op.uop.iq]--;
    if (op.takes_lq) lq_used--;
    if (op.takes_sq) sq_used--;
  endfunction

  // Mispredict of br: the younger entries leave; the tails return to the branch's pointers.
  function void mispredict(wk_ren_op br);
    int unsigned killed_lq = 0;
    int unsigned killed_sq = 0;
    while (rob.size() > 0 && rob[$] != br) begin
      wk_ren_op op = rob.pop_back();
      killed_lq += op.takes_lq;
      killed_sq += op.takes_sq;
      drop(op);
    end
    if (rob.size() == 0) begin
      error("mispredicted branch not in the ROB");
      return;
    end
    br.resolved = 1'b1;
    rob_tail = rob_inc(br.uop.rob_ptr, 1);
    // The branch's lq_ptr/sq_ptr are the allocation pointers after it
    if (lq_inc(
            br.uop.lq_ptr, killed_lq
        ) != lq_tail || sq_inc(
            br.uop.sq_ptr, killed_sq
        ) != sq_tail) begin
      error("branch lq_ptr/sq_ptr are not the allocation pointers after the branch");
    end
    lq_tail = br.uop.lq_ptr;
    sq_tail = br.uop.sq_ptr;
  endfunction

  function void flush();
    while (rob.size() > 0) drop(rob.pop_back());
    lq_tail = lq_head;
    sq_tail = sq_cmt;
  endfunction
endclass
