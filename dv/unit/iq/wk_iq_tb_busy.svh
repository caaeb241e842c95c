// wk_iq_tb_busy: the busy tables and the dispatch-time readiness of the issue-unit section.
// It gives the ready bit and shadow of every source of the ops dispatched in a cycle (a
// producer earlier in the same group, a wakeup of the cycle, the busy bit, the load resolution
// of the cycle) and applies the busy-table update at the edge.
class wk_iq_tb_busy;
  bit          busy_int                                                              [INT_PREGS];
  bit          busy_fp                                                               [ FP_PREGS];
  int unsigned n_group_dep;  // a source written by an earlier slot of the same group
  int unsigned n_dis_wake;  // a source woken in its dispatch cycle

  function new();
    n_group_dep = 0;
    n_dis_wake  = 0;
    reset();
  endfunction

  function void reset();
    foreach (busy_int[r]) busy_int[r] = 1'b0;
    foreach (busy_fp[r]) busy_fp[r] = 1'b0;
  endfunction

  function bit get(wk_isu_tag_t t);
    return t.fp ? busy_fp[int'(t.preg)] : busy_int[int'(t.preg)];
  endfunction

  function void put(wk_isu_tag_t t, bit v);
    if (t.fp) busy_fp[int'(t.preg)] = v;
    else if (t.preg != '0) busy_int[int'(t.preg)] = v;
  endfunction

  static function bit wake_cancelled(wk_isu_wakeup_t w, wk_iq_tb_cycle_t cyc);
    return w.shadow[0] && cyc.cancel;
  endfunction

  static function bit names(wk_isu_wakeup_t w, wk_isu_tag_t t);
    return w.valid && (w.fp == t.fp) && (w.pdst == t.preg);
  endfunction

  static function wk_isu_tag_t dst_tag(wk_uop_t u);
    wk_isu_tag_t t;
    t.fp   = u.rd_fp;
    t.preg = u.pdst;
    return t;
  endfunction

  // Ready bits and shadows of the sources of the group dis (accepted slots, in slot order)
  function void dispatch_ready(wk_iq_tb_op dis[$], wk_iq_tb_cycle_t cyc);
    foreach (dis[k]) begin
      for (int unsigned o = 0; o < OPS_MAX; o++) begin
        wk_isu_tag_t t;
        bit group_dep;
        bit woken;
        wk_shadow_t sh;
        t = dis[k].tag[o];
        dis[k].dis_ready[o] = 1'b1;
        dis[k].dis_shadow[o] = '0;
        if (t == '0) continue;
        group_dep = 1'b0;
        for (int j = 0; j < k; j++) begin
          if (dis[j].uop.rd_we && (dst_tag(dis[j].uop) == t)) group_dep = 1'b1;
        end
        woken = 1'b0;
        sh = '0;
        for (int unsigned b = 0; b < WAKE_N; b++) begin
          if (names(cyc.wake[b], t) && !wake_cancelled(cyc.wake[b], cyc)) begin
            woken = 1'b1;
            sh = sh | {1'b0, cyc.wake[b].shadow[1]};
          end
        end
        if (group_dep) begin
          dis[k].dis_ready[o] = 1'b0;
          n_group_dep++;
        end else if (woken) begin
          dis[k].dis_ready[o]  = 1'b1;
          dis[k].dis_shadow[o] = sh;
          n_dis_wake++;
        end else begin
          dis[k].dis_ready[o] = !get(t) &&
              !(cyc.cancel && (cyc.cancel_fp == t.fp) && (cyc.cancel_pdst == t.preg));
        end
      end
    end
  endfunction

  // The edge: the cancelled load's register set again, wakeups clear, dispatch sets (wins).
  function void update(wk_iq_tb_op dis[$], wk_iq_tb_cycle_t cyc);
    if (cyc.cancel) begin
      wk_isu_tag_t t;
      bit named;
      t.fp   = cyc.cancel_fp;
      t.preg = cyc.cancel_pdst;
      named  = 1'b0;
      for (int unsigned b = 0; b < WAKE_N; b++) begin
        if (names(cyc.wake[b], t) && !wake_cancelled(cyc.wake[b], cyc)) named = 1'b1;
      end
      if (!named) put(t, 1'b1);
    end
    for (int unsigned b = 0; b < WAKE_N; b++) begin
      if (cyc.wake[b].valid && !wake_cancelled(cyc.wake[b], cyc)) begin
        wk_isu_tag_t t;
        t.fp   = cyc.wake[b].fp;
        t.preg = cyc.wake[b].pdst;
        put(t, 1'b0);
      end
    end
    foreach (dis[k]) if (dis[k].uop.rd_we) put(dst_tag(dis[k].uop), 1'b1);
  endfunction
endclass
