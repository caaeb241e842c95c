// lsu_tb_ref_pkg: the transaction-level reference model of the LQ/SQ rules of doc/lsu.rst,
// written from the specification (never from the RTL): class lsu_tb_ref. The core model tells
// it every memory op in program order (dispatch), its first pass (M1 cycle, DTLB answer), every
// DTLB answer of a translating replay (a load or store that waited for its walk), its
// completion, kill and commit, and every cache write (done pulse), store drop and replay
// request of the LSU. From these it decides, at the cycle they are due:
// - which ordering-replay request a resolving store must raise (the oldest load that certainly
//   executed without seeing it) and which it may raise (every load the spec's executed flag can
//   name), so that a request is neither missed nor spurious nor younger than allowed;
// - the load-wait predictor rule: a load whose PC was trained before its first pass, with the
//   predictor on and no periodic clear in between, waits for every older store address and is
//   never a victim;
// - the partial-overlap rule: a load whose youngest older overlapping store does not cover it
//   completes only after that store has been written into the cache;
// - the drain rule: committed stores reach the cache in commit order, each exactly once, and
//   the written double word equals the program-order image of the drained stores.
// Load values and exceptions are checked by the core model at commit against the program-order
// memory of lsu_tb_pkg.
package lsu_tb_ref_pkg;

  import wk_pkg::*;
  import lsu_tb_pkg::*;

  // Cycles of the load-wait predictor's periodic clear (doc/lsu.rst, CLEAR_CYCLES), and the
  // uncertainty of its phase against the model's cycle count (both start at reset release)
  localparam longint LwpClearCycles = 16384;
  localparam longint LwpClearSlack = 16;

  // Load source classes for coverage (committed loads)
  typedef enum int {
    SRC_CACHE,          // no older overlapping store in the SQ during the load's life
    SRC_FWD,            // covered by an uncommitted store still in the SQ: forwarded
    SRC_FWD_COMMITTED,  // covered by a committed store not yet written: forwarded
    SRC_COVER_WAITED,   // covered, the store was written while the load was in flight
    SRC_STALL           // partial overlap with a store in the SQ: stalled until it was written
  } src_e;

  // Kinds of replay request for coverage
  typedef enum int {
    RP_ORDER_DONE,       // ordering: the victim had completed
    RP_ORDER_EXEC,       // ordering: the victim had executed but not completed
    RP_ORDER_LATE_KILL,  // ordering: the victim was killed in the request cycle
    RP_DTLB              // DTLB miss of an atomic's first pass (loads and stores wait)
  } rp_e;

  typedef struct {
    int unsigned     uid;
    wk_op_e          op;
    bit              is_load;        // OP_LOAD, OP_LOADU
    bit              is_store;       // OP_STORE
    bit              is_atomic;      // LR, SC, AMO
    longint unsigned va;
    longint unsigned pa;
    int unsigned     size;
    logic [7:0]      mask;
    longint unsigned dw;             // PA[55:3]
    bit              addr_fault;     // exception known at M2: never forwards, never blocks
    bit              dev;
    int unsigned     lwp;
    longint unsigned wdata;
    int unsigned     sq_idx;
    int unsigned     sq_pos;         // SQ ring position (wrap, index) of the uop's sq_ptr
    longint          m1;             // first pass in M1 (-1: not yet)
    bit              tlb_miss;       // its first pass missed the DTLB
    bit              tlb_wait;       // a load or store waiting for its translation
    longint          tlb_park;       // M2 cycle of its last miss
    longint          res;            // store: M1 cycle of the pass that gave its address
    longint          cpl;            // completion (-1: not yet)
    bit              cpl_exc;
    longint          kill;           // killed in this cycle (-1: not killed)
    bit              committed;
    longint          commit_cyc;
    longint          written;        // cache write or drop (-1: not yet)
    bit              drop_expected;
    bit              victim;
  } mop_t;

  class lsu_tb_ref;
    mop_t ops[int unsigned];
    int unsigned live[$];  // uncommitted, not killed, program order
    int unsigned drain_q[$];  // committed cacheable stores not yet written, in order
    int unsigned killed_recent[$];  // killed in the last few cycles
    int unsigned m1_op[longint];
    bit m1_tlb_miss[longint];  // the translating pass in M1 in that cycle missed the DTLB
    bit flush_at[longint];
    int unsigned last_st[longint unsigned];  // youngest committed store of each byte
    longint lwp_trained[64];
    longint lwp_on_since;  // LOAD_WAIT on since this cycle (-1: off)
    int unsigned errors;
    string msg_q[$];
    // Statistics and coverage counters
    int unsigned n_order_req;
    int unsigned n_dtlb_req;
    int unsigned n_tlb_wait;  // first passes of loads and stores that missed and waited
    int unsigned n_tlb_rewait;  // translating replays that missed again
    int unsigned n_tlb_st_res;  // stores whose address came from a translating replay
    int unsigned n_tlb_done;  // waiting ops that completed
    int unsigned n_tlb_killed;  // waiting ops killed (mispredict or flush) before completing
    int unsigned n_tlb_fault;  // waiting ops that completed with a page fault
    int unsigned n_must;  // stores whose search had a certain victim
    int unsigned n_may_only;  // requests naming a load that had not completed
    int unsigned n_pred_wait;  // loads the trained predictor held, checked
    int unsigned n_stall;
    int unsigned n_fwd;
    int unsigned n_fwd_committed;
    int unsigned n_drained;
    int unsigned n_dropped;
    int unsigned n_back_to_back;  // requests in consecutive cycles
    int unsigned n_cpl_search;  // victims that completed in the store's search cycle
    longint last_req_cyc;
    rp_e last_rp;
    src_e last_src;

    function new();
      foreach (lwp_trained[i]) lwp_trained[i] = -1;
      lwp_on_since = 0;
      errors = 0;
      last_req_cyc = -10;
    endfunction

    function void fail(longint cyc, string m);
      errors++;
      msg_q.push_back($sformatf("ERROR lsu_tb_ref @%0d: %s", cyc, m));
    endfunction

    function bit overlap(mop_t a, mop_t b);
      return (a.dw == b.dw) && ((a.mask & b.mask) != 0);
    endfunction

    function bit covers(mop_t s, mop_t l);
      return (s.dw == l.dw) && ((l.mask & ~s.mask) == 0);
    endfunction

    function bit clear_between(longint a, longint b);
      longint k;
      k = (a - LwpClearSlack) / LwpClearCycles;
      if (a - LwpClearSlack < 0) k = 0;
      for (longint c = k * LwpClearCycles; c <= b + LwpClearSlack; c += LwpClearCycles) begin
        if (c >= a - LwpClearSlack && c > 0) return 1'b1;
      end
      return 1'b0;
    endfunction

    // The predictor holds load l over the interval [from, to]: its bit was set before l's first
    // pass and not cleared since, and LOAD_WAIT was on throughout
    function bit predicted_wait(mop_t l, longint to);
      longint tr;
      tr = lwp_trained[l.lwp];
      if (tr < 0 || l.m1 < 0 || tr >= l.m1) return 1'b0;
      if (lwp_on_since < 0 || lwp_on_since > l.m1 - 2) return 1'b0;
      if (clear_between(tr, to)) return 1'b0;
      return 1'b1;
    endfunction

    function void set_load_wait(longint cyc, bit on);
      if (on && lwp_on_since < 0) lwp_on_since = cyc;
      if (!on) lwp_on_since = -1;
    endfunction

    // ---- Program-order events from the core model
    function void dispatch(mop_t o);
      o.m1 = -1;
      o.cpl = -1;
      o.kill = -1;
      o.written = -1;
      o.committed = 1'b0;
      o.victim = 1'b0;
      o.tlb_miss = 1'b0;
      o.tlb_wait = 1'b0;
      o.tlb_park = -1;
      o.res = -1;
      o.dw = o.pa >> 3;
      o.mask = dw_mask(o.pa, o.size);
      o.lwp = o.lwp & 63;
      ops[o.uid] = o;
      live.push_back(o.uid);
    endfunction

    function void first_pass(int unsigned uid, longint cyc);
      if (!ops.exists(uid)) return;
      ops[uid].m1 = cyc;
      m1_op[cyc]  = uid;
      // a store's address resolves in this pass unless its DTLB lookup misses (dtlb_answer);
      // a misaligned store makes no lookup and resolves with its exception
      if (ops[uid].is_store) ops[uid].res = cyc;
    endfunction

    // DTLB answer seen in M2 (cycle cyc) for the translating pass in M1 in cyc-1: the first
    // pass issued then, or else a replay of a load or store that waited (doc/lsu.rst, DTLB
    // miss). A store's replay is the SQ's address replay of the oldest waiting store; it is
    // matched by its virtual address and size to the oldest waiting store that has them. A
    // load's replay changes nothing the model checks: the load's first pass stays its M1
    // cycle (the spec's executed flag is clear until the replay), and its completion is
    // seen at the port.
    function void dtlb_answer(longint cyc, bit miss, bit store, longint unsigned va,
                              int unsigned size);
      int unsigned u;
      bit found;
      if (m1_op.exists(cyc - 1)) begin
        u = m1_op[cyc-1];
        m1_tlb_miss[cyc-1] = miss;
        if (miss) ops[u].tlb_miss = 1'b1;
        if (miss && !ops[u].is_atomic) begin
          ops[u].res = -1;
          ops[u].tlb_wait = 1'b1;
          ops[u].tlb_park = cyc;
          n_tlb_wait++;
        end
        return;
      end
      if (!store) begin
        if (miss) n_tlb_rewait++;
        return;
      end
      found = 1'b0;
      foreach (live[i]) begin
        u = live[i];
        if (ops[u].is_store && ops[u].tlb_wait && ops[u].va == va && ops[u].size == size) begin
          found = 1'b1;
          break;
        end
      end
      // a replay in its M2 cycle is not stopped by a kill of that cycle (the lookup is made)
      if (!found) begin
        foreach (killed_recent[i]) begin
          u = killed_recent[i];
          if (ops[u].is_store && ops[u].tlb_wait && ops[u].va == va && ops[u].size == size
              && ops[u].kill >= cyc - 1) begin
            ops[u].tlb_wait = 1'b0;
            return;
          end
        end
        fail(cyc, $sformatf("DTLB lookup of a store at %h that no waiting store has", va));
        foreach (killed_recent[i]) begin
          u = killed_recent[i];
          if (ops[u].is_store && ops[u].va == va) begin
            fail(cyc, $sformatf(
                 "  killed store uid %0d at %h: killed %0d, waiting %0d",
                 u,
                 va,
                 ops[u].kill,
                 ops[u].tlb_wait
                 ));
          end
        end
        return;
      end
      m1_op[cyc-1] = u;
      m1_tlb_miss[cyc-1] = miss;
      if (miss) begin
        ops[u].tlb_park = cyc;
        n_tlb_rewait++;
      end else begin
        ops[u].tlb_wait = 1'b0;
        ops[u].res = cyc - 1;
        n_tlb_st_res++;
      end
    endfunction

    function void complete(int unsigned uid, longint cyc, bit exc);
      if (!ops.exists(uid)) return;
      ops[uid].cpl = cyc;
      ops[uid].cpl_exc = exc;
      if (ops[uid].tlb_miss && !ops[uid].is_atomic) begin
        n_tlb_done++;
        if (exc) n_tlb_fault++;
      end
      ops[uid].tlb_wait = 1'b0;
      if (ops[uid].is_load && !exc) check_pred_completion(uid, cyc);
    endfunction

    function void kill(int unsigned uid, longint cyc);
      if (!ops.exists(uid)) return;
      ops[uid].kill = cyc;
      if (ops[uid].tlb_wait) n_tlb_killed++;
      while (killed_recent.size() > 0 && ops[killed_recent[0]].kill < cyc - 8) begin
        void'(killed_recent.pop_front());
      end
      killed_recent.push_back(uid);
      foreach (live[i]) begin
        if (live[i] == uid) begin
          live.delete(i);
          break;
        end
      end
    endfunction

    function void flush(longint cyc);
      flush_at[cyc] = 1'b1;
    endfunction

    // Commit of a memory op; returns the source class of a load (coverage)
    function src_e commit(int unsigned uid, longint cyc, bit exc);
      src_e src;
      src = SRC_CACHE;
      if (!ops.exists(uid)) return src;
      ops[uid].committed  = 1'b1;
      ops[uid].commit_cyc = cyc;
      if (live.size() > 0 && live[0] == uid) live.pop_front();
      else fail(cyc, $sformatf("commit of uid %0d out of program order", uid));
      if (exc) return src;
      if (ops[uid].is_load && !ops[uid].dev) src = check_load_sources(uid, cyc);
      if (ops[uid].is_store && !ops[uid].dev) begin
        drain_q.push_back(uid);
        for (int unsigned b = 0; b < 8; b++) begin
          if (ops[uid].mask[b]) last_st[(ops[uid].dw<<3)+b] = uid;
        end
      end
      last_src = src;
      return src;
    endfunction

    // ---- Partial-overlap rule and load source, at the load's commit (every older store has
    // committed; the youngest older store of each byte is in last_st)
    function src_e check_load_sources(int unsigned uid, longint cyc);
      int unsigned s;
      bit found;
      mop_t l;
      mop_t st;
      l = ops[uid];
      found = 1'b0;
      s = 0;
      for (int unsigned b = 0; b < 8; b++) begin
        longint unsigned a;
        a = (l.dw << 3) + b;
        if (l.mask[b] && last_st.exists(a) && (!found || last_st[a] > s)) begin
          s = last_st[a];
          found = 1'b1;
        end
      end
      if (!found) return SRC_CACHE;
      st = ops[s];
      if (st.written >= 0 && st.written < l.m1) return SRC_CACHE;
      if (!covers(st, l)) begin
        // the spec requires the load to wait until the store has been written
        if (st.written < 0 || st.written >= l.cpl) begin
          fail(cyc, $sformatf(
               "load uid %0d pa %h size %0d completed at %0d before the partially overlapping %s",
               uid,
               l.pa,
               l.size,
               l.cpl,
               $sformatf(
                   "store uid %0d (pa %h size %0d) was written (at %0d)",
                   s,
                   st.pa,
                   st.size,
                   st.written
               )
               ));
        end
        n_stall++;
        return SRC_STALL;
      end
      if (st.written >= 0 && st.written < l.cpl) return SRC_COVER_WAITED;
      if (st.commit_cyc < l.cpl) begin
        n_fwd_committed++;
        return SRC_FWD_COMMITTED;
      end
      n_fwd++;
      return SRC_FWD;
    endfunction

    // ---- Load-wait predictor: a held load completes only after every older store address
    function void check_pred_completion(int unsigned uid, longint cyc);
      mop_t l;
      l = ops[uid];
      if (!predicted_wait(l, cyc)) return;
      n_pred_wait++;
      foreach (live[i]) begin
        int unsigned u;
        u = live[i];
        if (u >= uid) break;
        if (ops[u].is_store && (ops[u].res < 0 || ops[u].res + 4 > cyc)) begin
          fail(cyc, $sformatf(
               "load uid %0d (lwp %0d trained at %0d) completed at %0d %s uid %0d (M1 %0d)",
               uid,
               l.lwp,
               lwp_trained[l.lwp],
               cyc,
               "before the address of older store",
               u,
               ops[u].res
               ));
        end
      end
    endfunction

    // ---- Store-address search: the loads a store resolving in M1 cycle t = c-3 (its first pass
    // or its translating replay) must (must_q) or may (may_q) name, evaluated at its request
    // cycle c from the loads' state up to c-1. A load that waits for its translation has its
    // first pass (M1) as the start of its life: it may be named from then on, and it must be
    // named only once it has completed (its translating replay had executed by then).
    function void search_sets(int unsigned s_uid, longint c, ref int unsigned must_q[$],
                              ref int unsigned may_q[$]);
      mop_t s;
      int unsigned cand[$];
      s = ops[s_uid];
      must_q.delete();
      may_q.delete();
      // ops alive in the search cycle: the live ones and those killed in the request cycle
      foreach (live[i]) if (live[i] > s_uid) cand.push_back(live[i]);
      foreach (killed_recent[i]) begin
        if (killed_recent[i] > s_uid && ops[killed_recent[i]].kill >= c) begin
          cand.push_back(killed_recent[i]);
        end
      end
      cand.sort();
      foreach (cand[i]) begin
        mop_t l;
        bit excluded;
        bit any_between;
        int unsigned u;
        u = cand[i];
        l = ops[u];
        if (!l.is_load || l.dev || l.addr_fault) continue;
        if (l.committed || !overlap(s, l)) continue;
        if (l.m1 < 0 || l.m1 >= c - 3) continue;
        // a younger store that covers the load and resolved before the load's first pass:
        // every pass of the load saw it (forwarded from it or waited for its data)
        excluded = 1'b0;
        any_between = 1'b0;
        for (int j = 0; j < i; j++) begin
          mop_t v;
          v = ops[cand[j]];
          if (!v.is_store) continue;
          if (overlap(v, l)) any_between = 1'b1;
          if (!v.addr_fault && v.res >= 0 && v.res < l.m1 && covers(v, l)) excluded = 1'b1;
        end
        if (excluded) continue;
        may_q.push_back(u);
        if (!any_between && l.cpl >= 0 && l.cpl <= c - 1 && !l.cpl_exc) must_q.push_back(u);
      end
    endfunction

    // Request port sampled in cycle c: valid, the named op (uid; 0 when it names no known op)
    // and the order-replay event output
    function void replay_port(longint c, bit valid, int unsigned named, bit evt, bit named_dead);
      int unsigned must_q[$];
      int unsigned may_q[$];
      int unsigned s_uid;
      bit have_store;
      bit searched;
      bit tlb_op;
      bit optional;
      have_store = m1_op.exists(c - 3);
      s_uid = have_store ? m1_op[c-3] : 0;
      tlb_op = have_store && m1_tlb_miss.exists(c - 3) && m1_tlb_miss[c-3];
      searched = have_store && ops[s_uid].is_store && !ops[s_uid].addr_fault && !tlb_op
                 && !(ops[s_uid].kill >= 0 && ops[s_uid].kill < c) && !flush_at.exists(c - 1);
      optional = flush_at.exists(c) || (have_store && ops[s_uid].kill == c);
      if (searched) search_sets(s_uid, c, must_q, may_q);
      if (searched && must_q.size() > 0) n_must++;
      if (valid) begin
        if (tlb_op && named == s_uid && ops[s_uid].is_atomic) begin
          n_dtlb_req++;
          last_rp = RP_DTLB;
          if (evt) fail(c, "DTLB-miss replay counted as an ordering replay");
          return;
        end
        if (!searched) begin
          fail(c, $sformatf(
               "replay request naming uid %0d without a store search (M1 op %0d)", named, s_uid));
          return;
        end
        if (!(named inside {may_q})) begin
          fail(c, $sformatf(
               "ordering replay of uid %0d: not a load the spec lets store uid %0d name (%0d %s)",
               named,
               s_uid,
               may_q.size(),
               "allowed"
               ));
          return;
        end
        foreach (must_q[i]) begin
          if (must_q[i] < named) begin
            fail(c, $sformatf(
                 "ordering replay of uid %0d for store uid %0d: older violating load uid %0d",
                 named,
                 s_uid,
                 must_q[i]
                 ));
            break;
          end
        end
        if (!evt) fail(c, "ordering replay without the order-replay event");
        if (predicted_wait(ops[named], c - 3)) begin
          fail(c, $sformatf(
               "ordering replay of uid %0d: its PC (lwp %0d) was trained at %0d, so it waits",
               named,
               ops[named].lwp,
               lwp_trained[ops[named].lwp]
               ));
        end
        n_order_req++;
        if (c == last_req_cyc + 1) n_back_to_back++;
        if (ops[named].cpl == c - 1) n_cpl_search++;
        last_req_cyc = c;
        ops[named].victim = 1'b1;
        lwp_trained[ops[named].lwp] = c;
        if (ops[named].kill == c || named_dead) last_rp = RP_ORDER_LATE_KILL;
        else if (ops[named].cpl >= 0 && ops[named].cpl < c) last_rp = RP_ORDER_DONE;
        else begin
          last_rp = RP_ORDER_EXEC;
          n_may_only++;
        end
      end else begin
        if (evt) fail(c, "order-replay event without a request");
        if (tlb_op && ops[s_uid].is_atomic && !(ops[s_uid].kill >= 0 && ops[s_uid].kill <= c)
            && !optional)
          fail(c, $sformatf("DTLB miss of uid %0d not replayed", s_uid));
        if (searched && must_q.size() > 0 && !optional) begin
          mop_t l;
          int unsigned sq_dist;
          l = ops[must_q[0]];
          sq_dist = (l.sq_pos + 2 * wk_cfg_pkg::SQ_ENTRIES - ops[s_uid].sq_pos)
                 % (2 * wk_cfg_pkg::SQ_ENTRIES);
          fail(c, $sformatf(
               "missed ordering violation: store uid %0d pa %h size %0d (M1 %0d), load uid %0d %s",
               s_uid,
               ops[s_uid].pa,
               ops[s_uid].size,
               c - 3,
               must_q[0],
               $sformatf(
                   "pa %h size %0d M1 %0d completed %0d; load sq_ptr %0d entries after the store%s",
                   l.pa,
                   l.size,
                   l.m1,
                   l.cpl,
                   sq_dist,
                   (sq_dist == wk_cfg_pkg::SQ_ENTRIES) ? " (the SQ was full at the load's dispatch)"
                                               : ""
               )
               ));
        end
      end
    endfunction

    // ---- Drain: done pulse of a store write (not atomic)
    function void store_done(longint c, int unsigned sq_idx, longint unsigned wdata);
      int unsigned u;
      longint unsigned exp;
      if (drain_q.size() == 0) begin
        fail(c, $sformatf("cache write of SQ entry %0d with no committed store to drain", sq_idx));
        return;
      end
      u = drain_q.pop_front();
      if (ops[u].sq_idx != sq_idx) begin
        fail(c, $sformatf(
             "cache write of SQ entry %0d, next committed store is entry %0d", sq_idx, ops[u].sq_idx
             ));
      end
      if (ops[u].drop_expected) fail(c, $sformatf("store uid %0d written, a drop expected", u));
      for (int unsigned b = 0; b < ops[u].size; b++) begin
        drn_mem[ops[u].pa+b] = ops[u].wdata[8*b+:8];
      end
      exp = 0;
      for (int unsigned b = 0; b < 8; b++) exp |= longint'(drn_rd((ops[u].dw << 3) + b)) << (8 * b);
      if (exp != wdata) begin
        fail(c, $sformatf(
             "cache write of store uid %0d pa %h: word %h, expected %h", u, ops[u].pa, wdata, exp));
      end
      ops[u].written = c;
      n_drained++;
    endfunction

    // Drop of a committed store at its drain (refill error), reported with its address
    function void store_drop(longint c, longint unsigned pa);
      int unsigned u;
      if (drain_q.size() == 0) begin
        fail(c, $sformatf("store drop reported (pa %h) with no committed store to drain", pa));
        return;
      end
      u = drain_q.pop_front();
      if (!ops[u].drop_expected || ops[u].pa != pa) begin
        fail(c, $sformatf(
             "store drop reported at pa %h: next store uid %0d pa %h (drop %0d)",
             pa,
             u,
             ops[u].pa,
             ops[u].drop_expected
             ));
      end
      ops[u].written = c - 1;
      n_dropped++;
    endfunction

    // Atomic write (SC or AMO) at the ROB head: the new word against the drained image
    function void atomic_done(longint c, int unsigned uid, longint unsigned wdata,
                              longint unsigned newval);
      longint unsigned exp;
      if (drain_q.size() != 0) fail(c, "atomic write with a committed store not yet written");
      for (int unsigned b = 0; b < ops[uid].size; b++) drn_mem[ops[uid].pa+b] = newval[8*b+:8];
      exp = 0;
      for (int unsigned b = 0; b < 8; b++) begin
        exp |= longint'(drn_rd((ops[uid].dw << 3) + b)) << (8 * b);
      end
      if (exp != wdata) begin
        fail(c, $sformatf(
             "atomic write uid %0d pa %h: word %h, expected %h", uid, ops[uid].pa, wdata, exp));
      end
    endfunction

    // Committed cacheable stores that have not been written, committed at or before cycle c
    function int unsigned undrained_before(longint c);
      int unsigned n;
      n = 0;
      foreach (drain_q[i]) if (ops[drain_q[i]].commit_cyc <= c) n++;
      return n;
    endfunction

  endclass

endpackage
