// wk_btbpf_model: cycle model of wk_btbpf from the L1-BTB prefetcher section. eval() gives the
// outputs of a cycle: the P1 probe and P3 check answers (from the buffer at the start of the
// cycle), the L2-BTB request, the clock enable and the registered event. clock() applies the
// inputs of the cycle at its end, in the section's order: T2 into the queue, T1 into T2 with
// the chain table, the triggers into T1, E1 and E2 with the grant and reservation, R1 and R2
// with the fill or free and the generation check, the L1-BTB shadow, the buffer's LRU order and
// L1-BTB write invalidations, and fence.i, which empties everything but the L1-BTB shadow.
class wk_btbpf_model;
  // ---- Trigger pipeline
  bit t1_init_valid;
  tb_trig_t t1_init;
  bit t1_chain_valid;
  tb_fill_t t1_chain;
  tb_cand_t t2[$];
  // ---- Chain table
  bit slot_valid[ChainSlots];
  bit slot_lap[ChainSlots];
  int unsigned slot_ctr[ChainSlots];
  int unsigned last_tag;
  // ---- Queue and engine
  tb_cand_t q[$];
  bit e2_valid;
  tb_cand_t e2;
  tb_inflight_t r1;
  tb_inflight_t r2;
  int unsigned gen;
  // ---- Prefetch buffer: entries and the LRU order (front = oldest)
  tb_pb_entry_t pb[PfbEntries];
  int unsigned lru[$];
  // ---- L1-BTB shadow: valid and compressed tag per set and way
  bit l1s_valid[L1Sets][L1Ways];
  logic [9:0] l1s_ctag[L1Sets][L1Ways];
  // ---- Registered event
  bit evt_issue_q;
`ifdef WK_BTBPF_TB_NR
  // ---- Next release: the L3-BTB read slot, the suppression table, their events
  tb_inflight_t x3;
  logic [1:0] supp[SuppEntries];
  int unsigned age_ptr;
  int unsigned age_cnt;
  bit evt_l3hit_q;
  bit evt_supp_q;
  bit evt_unused_q;
  wk_bpu_pf_l2req_t l3req;  // the X3 request of the cycle (eval)
  int chk_idx;  // the P3 check of the cycle that hits (eval), -1: none
  int unsigned n_supp_drop;
  int unsigned n_supp_drop_noaddr;
  int unsigned n_supp_biased_unsat;
  int unsigned n_train;
  int unsigned n_untrain;
  int unsigned n_train_lost;
  int unsigned n_age;
  int unsigned n_age_skipped;
  // Suppression tests of a counter written in the cycle before (the training write of the
  // table's previous cycle, or its aging step): the table must show that write at once
  int last_w_idx;
  int last_age_idx;
  int unsigned n_supp_test_after_train;
  int unsigned n_supp_test_after_age;
  int unsigned n_unused_evict;
  int unsigned n_unused_inval;
  int unsigned n_used_leave;
  int unsigned n_drop_mark;
  int unsigned n_drop_free;
  int unsigned n_x3_enter;
  int unsigned n_x3_busy_free;
  int unsigned n_x3_fill;
  int unsigned n_x3_miss;
  int unsigned n_x3_gen_drop;
  int unsigned n_x3_withdrawn;
  int unsigned n_x3_chain_lost;
  int unsigned n_x3_wait;  // cycles X3 waited for its grant
`endif

  // ---- Outputs of the cycle (eval)
  wk_bpu_pf_probe_t probe;
  wk_bpu_pf_late_t chk;
  wk_bpu_pf_l2req_t req;
  bit busy;
  int victim;  // reservation victim of this cycle, -1: none

  // ---- Counts (cover points)
  int unsigned n_init_trig;
  int unsigned n_init_addr[7];  // by wk_br_type_e
  int unsigned n_chain_trig;
  int unsigned n_chain_alive;
  int unsigned n_chain_dead_lap;
  int unsigned n_chain_dead_depth;
  int unsigned n_chain_two;
  int unsigned n_alloc;
  int unsigned n_alloc_reuse;
  int unsigned n_alloc_and_chain_same_slot;
  int unsigned n_dup_queue;
  int unsigned n_dup_e2;
  int unsigned n_dup_pb;
  int unsigned n_dup_cand;
  int unsigned n_q_full_drop;
  int unsigned n_cancel_l1;
  int unsigned n_cancel_pb;
  int unsigned n_cancel_e2;
  int unsigned n_grant;
  int unsigned n_victim_arrived;
  int unsigned n_req_blocked;
  int unsigned n_fill;
  int unsigned n_free;
  int unsigned n_gen_drop;
  int unsigned n_fence;
  int unsigned n_fence_inflight;
  int unsigned n_l1_inval;
  int unsigned n_probe_hit;
  int unsigned n_probe_pend;
  int unsigned n_chk_hit;
  int unsigned n_trig_disabled;
  int unsigned n_depth_reached;

  function new();
    reset();
  endfunction

  function void reset();
    t1_init_valid = 0;
    t1_chain_valid = 0;
    t1_init = '0;
    t1_chain = '0;
    t2.delete();
    for (int s = 0; s < ChainSlots; s++) begin
      slot_valid[s] = 0;
      slot_lap[s]   = 0;
      slot_ctr[s]   = 0;
    end
    last_tag = 2 * ChainSlots - 1;
    q.delete();
    e2_valid = 0;
    e2 = '0;
    r1 = '0;
    r2 = '0;
    gen = 0;
    lru.delete();
    for (int i = 0; i < PfbEntries; i++) begin
      pb[i] = '0;
      lru.push_back(i);
    end
    for (int s = 0; s < L1Sets; s++) begin
      for (int w = 0; w < L1Ways; w++) begin
        l1s_valid[s][w] = 0;
        l1s_ctag[s][w]  = '0;
      end
    end
    evt_issue_q = 0;
`ifdef WK_BTBPF_TB_NR
    x3 = '0;
    foreach (supp[i]) supp[i] = 2'd0;
    age_ptr = 0;
    age_cnt = 0;
    last_w_idx = -1;
    last_age_idx = -1;
    evt_l3hit_q = 0;
    evt_supp_q = 0;
    evt_unused_q = 0;
`endif
  endfunction

  function bit pb_shadow_match(logic [9:0] ct);
    for (int i = 0; i < PfbEntries; i++) begin
      if (pb[i].valid && tb_ctag(pb[i].pc) == ct) return 1;
    end
    return 0;
  endfunction

  function bit l1_shadow_match(logic [63:0] pc, logic [9:0] ct);
    int unsigned s;
    s = tb_index(pc, L1SetW);
    for (int w = 0; w < L1Ways; w++) begin
      if (l1s_valid[s][w] && l1s_ctag[s][w] == ct) return 1;
    end
    return 0;
  endfunction

  function bit can_reserve();
    for (int i = 0; i < PfbEntries; i++) begin
      if (!(pb[i].valid && !pb[i].arrived)) return 1;
    end
    return 0;
  endfunction

  // Reservation victim: the lowest-numbered invalid entry, else the LRU arrived entry.
  function int pick_victim();
    for (int i = 0; i < PfbEntries; i++) begin
      if (!pb[i].valid) return i;
    end
    foreach (lru[k]) begin
      if (pb[lru[k]].valid && pb[lru[k]].arrived) return int'(lru[k]);
    end
    return -1;
  endfunction

  function void make_newest(int unsigned i);
    foreach (lru[k]) begin
      if (lru[k] == i) begin
        lru.delete(k);
        break;
      end
    end
    lru.push_back(i);
  endfunction

  // ---- Outputs
  function void eval(logic [63:0] probe_pc, wk_bpu_pf_chk_t chk_in, bit trig_valid, bit enable,
                     bit fence);
    probe = '0;
    for (int i = 0; i < PfbEntries; i++) begin
      if (pb[i].valid && pb[i].pc[63:1] == probe_pc[63:1]) begin
        if (pb[i].arrived) begin
          probe.hit = 1'b1;
          probe.data = pb[i].data;
          probe.l2_way = PfL2WayW'(pb[i].l2_way);
`ifdef WK_BTBPF_TB_NR
          probe.l2_valid = pb[i].l2_valid;
`endif
        end else begin
          probe.pend = 1'b1;
        end
        probe.idx = PfIdxW'(i);
      end
    end
    chk = '0;
`ifdef WK_BTBPF_TB_NR
    chk_idx = -1;
`endif
    if (chk_in.valid) begin
      int unsigned i;
      i = int'(chk_in.idx);
      if (pb[i].valid && pb[i].arrived && pb[i].pc[63:1] == chk_in.pc[63:1]) begin
        chk.hit = 1'b1;
        chk.data = pb[i].data;
        chk.l2_way = PfL2WayW'(pb[i].l2_way);
`ifdef WK_BTBPF_TB_NR
        chk.l2_valid = pb[i].l2_valid;
        chk_idx = int'(i);
`endif
      end
    end
    req = '0;
    req.valid = e2_valid && can_reserve();
    req.pc = e2.pc;
    victim = req.valid ? pick_victim() : -1;
    busy = (trig_valid && enable) || t1_init_valid || t1_chain_valid || t2.size() != 0 ||
        e2_valid || r1.valid || r2.valid || q.size() != 0 || fence;
`ifdef WK_BTBPF_TB_NR
    l3req = '0;
    l3req.valid = x3.valid && !x3.granted;
    l3req.pc = x3.pc;
    busy = busy || x3.valid;
`endif
  endfunction

  // Addresses of an initial trigger (Table I, initial column).
  function void init_addrs(tb_trig_t t, ref logic [63:0] a[$]);
    a.delete();
    case (t.data.br_type)
      BR_COND: begin
        if (t.data.alt) a.push_back(t.taken ? tb_fallthrough(t.pc, t.data) : tb_target(t.data));
      end
      BR_CALL, BR_ICALL: a.push_back(tb_fallthrough(t.pc, t.data));
      default: ;
    endcase
  endfunction

  // Addresses of a chain trigger (Table I, chain column), in candidate order.
  function void chain_addrs(tb_fill_t f, ref logic [63:0] a[$]);
    a.delete();
    case (f.data.br_type)
      BR_COND: begin
        a.push_back(tb_target(f.data));
        if (f.data.alt) a.push_back(tb_fallthrough(f.pc, f.data));
      end
      BR_CALL, BR_ICALL, BR_JUMP, BR_IJUMP: a.push_back(tb_target(f.data));
      default: ;
    endcase
  endfunction

  function tb_cand_t cand(logic [63:0] pc, int unsigned tag, logic [15:0] sidx = '0, bit sval = 0);
    tb_cand_t c;
    c.pc   = {pc[63:1], 1'b0};
    c.ctag = tb_ctag(pc);
    c.tag  = 8'(tag);
    c.sidx = sidx;
    c.sval = sval;
    return c;
  endfunction

  function void clock(bit enable, wk_flush_t flush, logic [63:0] probe_pc, wk_bpu_pf_trig_t trig,
                      wk_bpu_pf_l1wr_t l1wr, bit gnt, wk_bpu_pf_l2rsp_t rsp, bit supp_en = 0,
                      bit l3_en = 0, bit l3_gnt = 0, wk_bpu_pf_l2rsp_t l3_rsp = '0);
    bit fence;
    tb_cand_t t2_n[$];
    tb_cand_t q_n[$];
    bit slot_valid_n[ChainSlots];
    bit slot_lap_n[ChainSlots];
    int unsigned slot_ctr_n[ChainSlots];
    int unsigned last_tag_n;
    bit e2_valid_n;
    tb_cand_t e2_n;
    tb_inflight_t r1_n;
    tb_inflight_t r2_n;
    bit fill_n;
    tb_fill_t fill;
    int unsigned free_slots;
    logic [63:0] a[$];
    bit granted;
`ifdef WK_BTBPF_TB_NR
    tb_inflight_t x3_n;
    bit x3_fill;
    tb_fill_t x3_f;
    // Departures of the cycle, per entry: 1 used, 2 unused (a drop counts as unused)
    int unsigned dep[PfbEntries];
    bit ev_supp;
    bit ev_l3hit;
    bit r2_drop;
    bit r2_to_x3;
    bit x3_answer;
    bit use_n[PfbEntries];
    logic [15:0] pb_sidx_q[PfbEntries];
    bit pb_sval_q[PfbEntries];
    foreach (dep[i]) begin
      dep[i] = 0;
      pb_sidx_q[i] = pb[i].sidx;
      pb_sval_q[i] = pb[i].sval;
    end
    foreach (use_n[i]) use_n[i] = 0;
    r2_drop = 0;
    r2_to_x3 = 0;
    x3_answer = 0;
    ev_supp = 0;
    ev_l3hit = 0;
    x3_n = x3;
    x3_fill = 0;
    x3_f = '0;
`endif

    fence   = flush.valid && flush.kind == FLUSH_FENCE_I;
    granted = req.valid && gnt;
`ifdef WK_BTBPF_TB_NR
    // An L1-BTB write of the block in the answer's cycle drops that answer as the mark does
    // (the fill does not win over it)
    if (r2.valid && l1wr.valid && pb[r2.idx].pc[63:1] == l1wr.pc[63:1]) pb[r2.idx].drop = 1;
    if (x3.valid && x3.granted && longint'(tb_cycle) == x3.gnt_cyc + 3 && l1wr.valid &&
        pb[x3.idx].pc[63:1] == l1wr.pc[63:1])
      pb[x3.idx].drop = 1;
`endif

    // ---- T2: duplicate suppression against the queue, E2, the PB shadow and earlier
    // candidates, then as many as there are free entries at the start of the cycle.
    q_n = q;
    free_slots = PfqEntries - q.size();
    begin
      tb_cand_t kept[$];
      foreach (t2[k]) begin
        bit dup;
        dup = 0;
        foreach (q[j]) if (q[j].ctag == t2[k].ctag) dup = 1;
        if (dup) n_dup_queue++;
        if (!dup && e2_valid && e2.ctag == t2[k].ctag) begin
          dup = 1;
          n_dup_e2++;
        end
        if (!dup && pb_shadow_match(t2[k].ctag)) begin
          dup = 1;
          n_dup_pb++;
        end
        if (!dup) begin
          foreach (t2[j]) if (j < k && t2[j].ctag == t2[k].ctag) dup = 1;
          if (dup) n_dup_cand++;
        end
        if (!dup) kept.push_back(t2[k]);
        else if (tb_trace) $display("TRACE %0d T2 %h duplicate", tb_cycle, t2[k].pc);
      end
      foreach (kept[k]) begin
        if (k < free_slots) q_n.push_back(kept[k]);
        else n_q_full_drop++;
        if (tb_trace)
          $display(
              "TRACE %0d T2 %h tag %0d %s",
              tb_cycle,
              kept[k].pc,
              kept[k].tag,
              k < free_slots ? "queued" : "dropped (full)"
          );
      end
    end

    // ---- T1: chain table and candidates (from the table at the start of the cycle)
    slot_valid_n = slot_valid;
    slot_lap_n   = slot_lap;
    slot_ctr_n   = slot_ctr;
    last_tag_n   = last_tag;
    t2_n.delete();
    if (t1_chain_valid) begin
      int unsigned c;
      int unsigned s;
      c = t1_chain.tag;
      s = c % ChainSlots;
      n_chain_trig++;
      if (slot_valid[s] && slot_lap[s] == (c / ChainSlots) && slot_ctr[s] != 0) begin
        n_chain_alive++;
        chain_addrs(t1_chain, a);
        // Only a trigger that yields an address takes a generation of the chain's depth.
        if (a.size() != 0) begin
          slot_ctr_n[s] = slot_ctr[s] - 1;
          if (slot_ctr[s] == 1) n_depth_reached++;
        end
        if (tb_trace)
          $display(
              "TRACE %0d T1 chain %h %s tag %0d counter %0d: %0d addresses",
              tb_cycle,
              t1_chain.pc,
              t1_chain.data.br_type.name(),
              c,
              slot_ctr[s],
              a.size()
          );
        if (a.size() == 2) n_chain_two++;
`ifdef WK_BTBPF_TB_NR
        foreach (a[k]) t2_n.push_back(cand(a[k], c, t1_chain.sidx, t1_chain.sval));
`else
        foreach (a[k]) t2_n.push_back(cand(a[k], c));
`endif
      end else if (slot_valid[s] && slot_lap[s] == (c / ChainSlots)) begin
        if (tb_trace)
          $display("TRACE %0d T1 chain %h tag %0d past depth", tb_cycle, t1_chain.pc, c);
        n_chain_dead_depth++;
      end else begin
        if (tb_trace) $display("TRACE %0d T1 chain %h tag %0d ended", tb_cycle, t1_chain.pc, c);
        n_chain_dead_lap++;
      end
    end
`ifdef WK_BTBPF_TB_NR
    // Suppression test of the initial trigger, on the table at the start of the cycle: a
    // strongly biased conditional whose counter is saturated is dropped.
    if (t1_init_valid && supp_en && t1_init.data.br_type == BR_COND && t1_init.biased) begin
      if (int'(tb_sidx(t1_init.pc, t1_init.data)) == last_w_idx) n_supp_test_after_train++;
      if (int'(tb_sidx(t1_init.pc, t1_init.data)) == last_age_idx) n_supp_test_after_age++;
    end
    if (t1_init_valid && supp_en && t1_init.data.br_type == BR_COND && t1_init.biased &&
        supp[tb_sidx(
            t1_init.pc, t1_init.data
        )] == 2'd3) begin
      init_addrs(t1_init, a);
      n_init_trig++;
      if (a.size() != 0) begin
        ev_supp = 1;
        n_supp_drop++;
      end else begin
        n_supp_drop_noaddr++;
      end
      if (tb_trace) $display("TRACE %0d T1 initial %h suppressed", tb_cycle, t1_init.pc);
      t1_init_valid = 0;
    end else if (t1_init_valid && t1_init.data.br_type == BR_COND && t1_init.biased &&
                 t1_init.data.alt) begin
      n_supp_biased_unsat++;
    end
    if (tb_trace && t1_init_valid && t1_init.data.br_type == BR_COND)
      $display(
          "TRACE %0d T1 conditional %h off %0d biased %b index %0d counter %0d",
          tb_cycle,
          t1_init.pc,
          t1_init.data.br_off,
          t1_init.biased,
          tb_sidx(
              t1_init.pc, t1_init.data
          ),
          supp[tb_sidx(
              t1_init.pc, t1_init.data
          )]
      );
`endif
    if (t1_init_valid) begin
      n_init_trig++;
      init_addrs(t1_init, a);
      if (a.size() != 0) begin
        int unsigned c;
        int unsigned s;
        c = (last_tag + 1) % (2 * ChainSlots);
        s = c % ChainSlots;
        n_alloc++;
        if (slot_valid[s]) n_alloc_reuse++;
        if (t1_chain_valid && (t1_chain.tag % ChainSlots) == s) n_alloc_and_chain_same_slot++;
        n_init_addr[int'(t1_init.data.br_type)]++;
        last_tag_n = c;
        if (tb_trace)
          $display(
              "TRACE %0d T1 initial %h %s allocates tag %0d",
              tb_cycle,
              t1_init.pc,
              t1_init.data.br_type.name(),
              c
          );
        slot_valid_n[s] = 1;
        slot_lap_n[s]   = (c / ChainSlots) != 0;
        slot_ctr_n[s]   = ChainDepth;
`ifdef WK_BTBPF_TB_NR
        t2_n.push_back(
            cand(a[0], c, tb_sidx(t1_init.pc, t1_init.data), t1_init.data.br_type == BR_COND));
`else
        t2_n.push_back(cand(a[0], c));
`endif
      end
    end

    // ---- R2: fill, free or drop; the chain trigger of a fill goes to T1
    fill_n = 0;
    fill   = '0;
`ifdef WK_BTBPF_TB_NR
    // ---- X3: its grant, then its answer three cycles later (as in R2; the chain trigger of an
    // R2 fill of the same cycle wins)
    if (x3.valid && !x3.granted && l3_gnt) begin
      x3_n.granted = 1;
      x3_n.gnt_cyc = longint'(tb_cycle);
    end else if (x3.valid && !x3.granted) begin
      n_x3_wait++;
    end
    if (x3.valid && x3.granted && longint'(tb_cycle) == x3.gnt_cyc + 3) begin
      x3_n = '0;
      x3_answer = 1;
      if (x3.gen != gen) begin
        n_x3_gen_drop++;
      end else if (pb[x3.idx].drop) begin
        // Freed by the mark: a drop unused (a training event), hit or miss
        n_drop_free++;
        dep[x3.idx] = 2;
      end else if (l3_rsp.valid && l3_rsp.hit) begin
        n_x3_fill++;
        // A fence.i of the same cycle clears the entry at that edge: nothing is filled
        ev_l3hit  = !fence;
        x3_fill   = 1;
        x3_f.pc   = x3.pc;
        x3_f.data = l3_rsp.data;
        x3_f.tag  = x3.tag;
        x3_f.sidx = x3.sidx;
        x3_f.sval = x3.sval;
      end else begin
        n_x3_miss++;
      end
    end
    if (r2.valid) begin
      if (r2.gen != gen) begin
        n_gen_drop++;
      end else if (pb[r2.idx].drop) begin
        n_drop_free++;
        dep[r2.idx] = 2;
        r2_drop = 1;
      end else if (rsp.valid && rsp.hit) begin
        n_fill++;
        fill_n = 1;
        fill.pc = pb[r2.idx].pc;
        fill.data = rsp.data;
        fill.tag = r2.tag;
        fill.sidx = r2.sidx;
        fill.sval = r2.sval;
      end else if (HasL3 && l3_en && !x3.valid) begin
        // The miss goes on to the L3-BTB: the entry stays reserved
        n_x3_enter++;
        r2_to_x3 = 1;
        x3_n = r2;
        x3_n.pc = pb[r2.idx].pc;
        x3_n.granted = 0;
      end else if (HasL3 && l3_en) begin
        n_x3_busy_free++;
        n_free++;
      end else begin
        n_free++;
      end
    end
`else
    if (r2.valid) begin
      if (r2.gen != gen) begin
        n_gen_drop++;
      end else if (rsp.valid && rsp.hit) begin
        n_fill++;
        fill_n = 1;
        fill.pc = pb[r2.idx].pc;
        fill.data = rsp.data;
        fill.tag = r2.tag;
      end else begin
        n_free++;
      end
    end
`endif

    // ---- E1 and E2
    e2_valid_n = e2_valid && !granted;
    e2_n = e2;
    if (q.size() != 0 && (!e2_valid || granted)) begin
      tb_cand_t h;
      h = q[0];
      void'(q_n.pop_front());
      if (tb_trace) $display("TRACE %0d E1 %h", tb_cycle, h.pc);
      if (l1_shadow_match(h.pc, h.ctag)) begin
        n_cancel_l1++;
      end else if (pb_shadow_match(h.ctag)) begin
        n_cancel_pb++;
      end else if (e2_valid && e2.ctag == h.ctag) begin
        n_cancel_e2++;
      end else begin
        e2_valid_n = 1;
        e2_n = h;
      end
    end
    if (e2_valid && !can_reserve()) n_req_blocked++;

    // ---- R1 and R2 registers
    r2_n = r1;
    r1_n = '0;

    // ---- Prefetch buffer. Per entry and edge the section's priority is fence.i clear,
    // reservation, fill or free, L1-BTB write invalidation: applied here from the lowest to the
    // highest (fence.i below), each later one overriding. The invalidation takes entries
    // arrived at the start of the cycle (a reserved entry's answer is in flight). LRU: probe
    // hits (start of the cycle), then the reservation, become the newest.
`ifdef WK_BTBPF_TB_NR
    // Used bits: a probe hit and a P3 check hit, at the edge (after the departures, which take
    // the bit as it was)
    for (int i = 0; i < PfbEntries; i++) begin
      if (pb[i].valid && pb[i].arrived && pb[i].pc[63:1] == probe_pc[63:1]) use_n[i] = 1;
    end
    if (chk_idx >= 0) use_n[chk_idx] = 1;
`endif
    for (int i = 0; i < PfbEntries; i++) begin
      if (pb[i].valid && pb[i].pc[63:1] == probe_pc[63:1]) begin
        make_newest(i);
        if (pb[i].arrived) n_probe_hit++;
        else n_probe_pend++;
      end
    end
    if (l1wr.valid) begin
      for (int i = 0; i < PfbEntries; i++) begin
        if (pb[i].valid && pb[i].arrived && pb[i].pc[63:1] == l1wr.pc[63:1]) begin
`ifdef WK_BTBPF_TB_NR
          dep[i] = (pb[i].used || use_n[i]) ? 1 : 2;
          if (dep[i] == 1) n_used_leave++;
          else n_unused_inval++;
`endif
          pb[i].valid   = 0;
          pb[i].arrived = 0;
          n_l1_inval++;
        end
`ifdef WK_BTBPF_TB_NR
        // A reserved entry of the written block is marked to be dropped at its answer
        if (pb[i].valid && !pb[i].arrived && pb[i].pc[63:1] == l1wr.pc[63:1]) begin
          pb[i].drop = 1;
          n_drop_mark++;
        end
`endif
      end
      // L1-BTB shadow: the written set and way
      for (int w = 0; w < L1Ways; w++) begin
        if (l1wr.way[w]) begin
          l1s_valid[tb_index(l1wr.pc, L1SetW)][w] = 1;
          l1s_ctag[tb_index(l1wr.pc, L1SetW)][w]  = tb_ctag(l1wr.pc);
        end
      end
    end
`ifdef WK_BTBPF_TB_NR
    // Fill or free of R2 and of X3 (the drop bit as it was at the start of the cycle: saved
    // in dep); a miss that went on to X3 stays reserved
    if (r2.valid && r2.gen == gen) begin
      if (r2_drop) begin
        pb[r2.idx].valid   = 0;
        pb[r2.idx].arrived = 0;
        pb[r2.idx].drop    = 0;
      end else if (rsp.valid && rsp.hit) begin
        pb[r2.idx].valid = 1;
        pb[r2.idx].arrived = 1;
        pb[r2.idx].data = rsp.data;
        pb[r2.idx].l2_way = int'(rsp.way);
        pb[r2.idx].l2_valid = 1;
        pb[r2.idx].drop = 0;
      end else if (r2_to_x3) begin
        // stays reserved
      end else begin
        pb[r2.idx].valid   = 0;
        pb[r2.idx].arrived = 0;
        pb[r2.idx].drop    = 0;
      end
    end
    if (x3_answer && x3.gen == gen) begin
      if (x3_fill) begin
        pb[x3.idx].valid = 1;
        pb[x3.idx].arrived = 1;
        pb[x3.idx].data = l3_rsp.data;
        pb[x3.idx].l2_way = 0;
        pb[x3.idx].l2_valid = 0;
        pb[x3.idx].drop = 0;
      end else begin
        pb[x3.idx].valid   = 0;
        pb[x3.idx].arrived = 0;
        pb[x3.idx].drop    = 0;
      end
    end
`else
    if (r2.valid && r2.gen == gen) begin
      if (rsp.valid && rsp.hit) begin
        pb[r2.idx].valid = 1;
        pb[r2.idx].arrived = 1;
        pb[r2.idx].data = rsp.data;
        pb[r2.idx].l2_way = int'(rsp.way);
      end else begin
        pb[r2.idx].valid   = 0;
        pb[r2.idx].arrived = 0;
      end
    end
`endif
    if (granted) begin
      n_grant++;
      if (tb_trace) $display("TRACE %0d grant %h into %0d", tb_cycle, e2.pc, victim);
      if (victim < 0) tb_error("btbpf model: grant without a victim");
      else begin
`ifdef WK_BTBPF_TB_NR
        // An arrived victim leaves the buffer, used or unused as it was
        if (pb[victim].valid && pb[victim].arrived) begin
          dep[victim] = (pb[victim].used || use_n[victim]) ? 1 : 2;
          if (dep[victim] == 1) n_used_leave++;
          else n_unused_evict++;
        end
`endif
        if (pb[victim].valid) n_victim_arrived++;
        pb[victim].valid = 1;
        pb[victim].arrived = 0;
        pb[victim].pc = e2.pc;
        pb[victim].data = '0;
        pb[victim].l2_way = 0;
        make_newest(victim);
        r1_n.valid = 1;
        r1_n.idx   = victim;
        r1_n.tag   = e2.tag;
        r1_n.gen   = gen;
`ifdef WK_BTBPF_TB_NR
        r1_n.sidx = e2.sidx;
        r1_n.sval = e2.sval;
        // A write of the block in the reservation's own cycle sets the mark with it
        pb[victim].drop = l1wr.valid && l1wr.pc[63:1] == e2.pc[63:1];
        if (pb[victim].drop) n_drop_mark++;
        pb[victim].used = 0;
        pb[victim].l2_valid = 0;
        pb[victim].sidx = e2.sidx;
        pb[victim].sval = e2.sval;
`endif
      end
    end

    // ---- Triggers into T1 (enable of this cycle)
    t1_init_valid = trig.valid && enable;
    t1_init.pc = trig.pc;
    t1_init.data = trig.data;
    t1_init.taken = trig.taken;
    if (trig.valid && !enable) n_trig_disabled++;
    t1_chain_valid = fill_n && enable;
    t1_chain = fill;
`ifdef WK_BTBPF_TB_NR
    t1_init.biased = trig.biased;
    // An X3 fill's chain trigger, unless an R2 fill takes T1 in the same cycle
    if (x3_fill && fill_n) n_x3_chain_lost++;
    if (x3_fill && !fill_n) begin
      t1_chain_valid = enable;
      t1_chain = x3_f;
    end
    // Used bits of entries that stay (a departure or a reservation of the cycle wins)
    for (int i = 0; i < PfbEntries; i++) begin
      if (use_n[i] && dep[i] == 0 && !(granted && victim == i) && pb[i].valid && pb[i].arrived)
        pb[i].used = 1;
    end
    // A fence.i clears every entry at this edge, above all else: no departure of the cycle is a
    // training event (a fence.i clear is neither used nor unused)
    if (fence) foreach (dep[i]) dep[i] = 0;
    // Suppression table: one training write per cycle (an untrain of the lowest entry that
    // left used, else a train of the lowest that left or was dropped unused; entries with
    // sval only), then the aging step of the cycle unless the write took its counter
    begin
      int w_idx;
      logic [1:0] w_val;
      int n_cand;
      w_idx  = -1;
      n_cand = 0;
      for (int i = 0; i < PfbEntries; i++) begin
        if (dep[i] == 1 && pb_sval_q[i]) begin
          n_cand++;
          if (w_idx < 0) begin
            w_idx = int'(pb_sidx_q[i]);
            w_val = 2'd0;
          end
        end
      end
      if (w_idx >= 0) n_untrain++;
      for (int i = 0; i < PfbEntries; i++) begin
        if (dep[i] == 2 && pb_sval_q[i]) begin
          n_cand++;
          if (w_idx < 0) begin
            w_idx = int'(pb_sidx_q[i]);
            w_val = (supp[w_idx] == 2'd3) ? 2'd3 : supp[w_idx] + 2'd1;
            n_train++;
          end
        end
      end
      if (n_cand > 1) n_train_lost += n_cand - 1;
      last_w_idx   = w_idx;
      last_age_idx = -1;
      if (age_cnt == SuppDecay - 1) begin
        n_age++;
        last_age_idx = int'(age_ptr);
        if (w_idx == int'(age_ptr)) n_age_skipped++;
        else if (supp[age_ptr] != 2'd0) supp[age_ptr] = supp[age_ptr] - 2'd1;
        age_ptr = (age_ptr + 1) % SuppEntries;
        age_cnt = 0;
      end else begin
        age_cnt++;
      end
      if (w_idx >= 0) begin
        supp[w_idx] = w_val;
        if (tb_trace) $display("TRACE %0d suppression %0d = %0d", tb_cycle, w_idx, w_val);
      end
    end
    evt_supp_q   = ev_supp;
    evt_l3hit_q  = ev_l3hit;
    evt_unused_q = 0;
    foreach (dep[i]) if (dep[i] == 2) evt_unused_q = 1;
    x3 = x3_n;
`endif

    // ---- Commit the next state
    t2 = t2_n;
    q = q_n;
    slot_valid = slot_valid_n;
    slot_lap = slot_lap_n;
    slot_ctr = slot_ctr_n;
    last_tag = last_tag_n;
    e2_valid = e2_valid_n;
    e2 = e2_n;
    r1 = r1_n;
    r2 = r2_n;
    evt_issue_q = granted;

    // ---- fence.i: everything but the L1-BTB shadow and the reads in flight
    if (fence) begin
      n_fence++;
      if (r1.valid || r2.valid) n_fence_inflight++;
      t1_init_valid  = 0;
      t1_chain_valid = 0;
      t2.delete();
      q.delete();
      e2_valid = 0;
      for (int i = 0; i < PfbEntries; i++) begin
        pb[i].valid   = 0;
        pb[i].arrived = 0;
      end
      for (int s = 0; s < ChainSlots; s++) slot_valid[s] = 0;
      last_tag = 2 * ChainSlots - 1;
      gen = (gen + 1) % 4;
`ifdef WK_BTBPF_TB_NR
      // An X3 request not yet granted is withdrawn; a granted read keeps the slot until its
      // answer, which the generation drops
      // (a grant in the fence.i's own cycle is withdrawn too: fence.i comes first at the edge;
      // its answer three cycles later finds no read in flight)
      if (x3.valid && (!x3.granted || x3.gnt_cyc == longint'(tb_cycle))) begin
        x3 = '0;
        n_x3_withdrawn++;
      end
      for (int i = 0; i < PfbEntries; i++) pb[i].drop = 0;
`endif
    end
  endfunction
endclass
