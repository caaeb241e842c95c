// wk_iq_ref_queue: reference scheduler of one issue queue, cycle by cycle, from the rules of the
// issue-unit section (dispatch, port binding, select, load speculation, kill and flush). Entries
// are kept in a list in dispatch order, so the oldest requester is the first one in the list;
// the design's entry indices and age matrix are not modelled. evaluate() gives the issues of a
// cycle from its inputs; update() applies the edge that ends it.
class wk_iq_ref_queue;
  int unsigned q;
  int unsigned entries;
  int unsigned ports;
  int unsigned operands;
  bit has_std;
  wk_iq_ref_entry list[$];
  bit toggle[FU_N];  // next port of a class that two ports take: 0 first, 1 second
  int unsigned free_q;  // registered free count

  // Results of evaluate() for the current cycle
  bit iss_valid[PORTS_MAX];
  wk_iq_tb_op iss_op[PORTS_MAX];
  bit iss_spec[PORTS_MAX];
  bit std_valid;
  wk_iq_tb_op std_op;
  bit std_spec;
  int gnt_main[PORTS_MAX];  // list index of the grant, -1 for none
  int gnt_std;
  bit std_withdrawn;  // the store-data grant yielded to an sfence.vma
  wk_shadow_t ish_main[$];  // issue shadow of each entry
  wk_shadow_t ish_std[$];
  // Event counts for the end-of-test coverage check
  int unsigned n_issue;
  int unsigned n_spec_issue;
  int unsigned n_replay;
  int unsigned n_cancel_at_select;
  int unsigned n_kill_entry;
  int unsigned n_withdraw;
  int unsigned n_both_halves;
  int unsigned n_blocked;
  int unsigned n_multi_issue;
  int unsigned n_full;

  function new(int unsigned q_i, int unsigned entries_i, int unsigned ports_i,
               int unsigned operands_i, bit has_std_i);
    q = q_i;
    entries = entries_i;
    ports = ports_i;
    operands = operands_i;
    has_std = has_std_i;
    n_issue = 0;
    n_spec_issue = 0;
    n_replay = 0;
    n_cancel_at_select = 0;
    n_kill_entry = 0;
    n_withdraw = 0;
    n_both_halves = 0;
    n_blocked = 0;
    n_multi_issue = 0;
    n_full = 0;
    reset();
  endfunction

  function void reset();
    list.delete();
    for (int unsigned c = 0; c < FU_N; c++) toggle[c] = 1'b0;
    free_q = entries;
  endfunction

  function int unsigned count();
    return list.size();
  endfunction

  // Ports that take class fu, in increasing order
  function void class_ports(wk_fu_e fu, output int unsigned n, output int unsigned first,
                            output int unsigned second);
    n = 0;
    first = 0;
    second = 0;
    for (int unsigned p = 0; p < ports; p++) begin
      if (port_classes(q, p) [fu]) begin
        if (n == 0) first = p;
        else second = p;
        n++;
      end
    end
  endfunction

  function bit wake_match(wk_isu_wakeup_t w, wk_isu_tag_t t);
    return w.valid && (w.fp == t.fp) && (w.pdst == t.preg);
  endfunction

  function bit kills(wk_iq_ref_entry e, wk_iq_tb_cycle_t cyc);
    return cyc.flush || (cyc.br.valid && cyc.br.mispredict && e.mask[cyc.br.br_tag]);
  endfunction

  // Operand o available in this cycle, and the shadow it gives an issue
  function void operand(wk_iq_ref_entry e, int unsigned o, wk_iq_tb_cycle_t cyc, output bit avail,
                        output wk_shadow_t ish);
    avail = e.ready[o];
    ish   = e.ready[o] ? e.shadow[o] : '0;
    for (int unsigned b = 0; b < WAKE_N; b++) begin
      if (wake_match(cyc.wake[b], e.op.tag[o])) begin
        avail = 1'b1;
        ish   = ish | cyc.wake[b].shadow;
      end
    end
  endfunction

  function void evaluate(wk_iq_tb_cycle_t cyc);
    bit req_main[$];
    bit req_std [$];
    ish_main.delete();
    ish_std.delete();
    for (int unsigned i = 0; i < list.size(); i++) begin
      wk_iq_ref_entry e;
      bit main_avail;
      bit std_avail;
      wk_shadow_t mi;
      wk_shadow_t si;
      e = list[i];
      main_avail = 1'b1;
      std_avail = 1'b1;
      mi = '0;
      si = '0;
      for (int unsigned o = 0; o < operands; o++) begin
        bit a;
        wk_shadow_t s;
        operand(e, o, cyc, a, s);
        if (e.main_needs(o)) begin
          main_avail = main_avail && a;
          mi = mi | s;
        end else begin
          std_avail = a;
          si = s;
        end
      end
      ish_main.push_back(mi);
      ish_std.push_back(si);
      req_main.push_back(
          e.main_pend && !e.main_spec && main_avail && !cyc.block[q][e.port][e.op.uop.fu]);
      req_std.push_back(e.split && e.std_pend && !e.std_spec && std_avail);
      if (e.main_pend && !e.main_spec && main_avail && cyc.block[q][e.port][e.op.uop.fu]) begin
        n_blocked++;
      end
    end
    // Each port grants its oldest request.
    for (int unsigned p = 0; p < PORTS_MAX; p++) begin
      gnt_main[p] = -1;
      iss_valid[p] = 1'b0;
      iss_op[p] = null;
      iss_spec[p] = 1'b0;
    end
    gnt_std = -1;
    for (int unsigned i = 0; i < list.size(); i++) begin
      if (req_main[i] && (gnt_main[list[i].port] < 0)) gnt_main[list[i].port] = i;
      if (has_std && req_std[i] && (gnt_std < 0)) gnt_std = i;
    end
    std_withdrawn = 1'b0;
    if (has_std && (gnt_main[0] >= 0) && (gnt_std >= 0)) begin
      if ((list[gnt_main[0]].op.uop.op == OP_SFENCE) && list[gnt_main[0]].op.uop.rs2_used) begin
        std_withdrawn = 1'b1;
        gnt_std = -1;
      end
    end
    for (int unsigned p = 0; p < ports; p++) begin
      if (gnt_main[p] >= 0) begin
        wk_iq_ref_entry e;
        e = list[gnt_main[p]];
        iss_op[p] = e.op;
        iss_spec[p] = ish_main[gnt_main[p]][1];
        iss_valid[p] = !kills(e, cyc) && !(ish_main[gnt_main[p]][0] && cyc.cancel);
      end
    end
    std_valid = 1'b0;
    std_op = null;
    std_spec = 1'b0;
    if (gnt_std >= 0) begin
      std_op = list[gnt_std].op;
      std_spec = ish_std[gnt_std][1];
      std_valid = !kills(list[gnt_std], cyc) && !(ish_std[gnt_std][0] && cyc.cancel);
    end
  endfunction

  // The edge that ends the cycle: half states, operands, masks, frees, then dispatch.
  function void update(wk_iq_tb_cycle_t cyc, int unsigned cycle, wk_iq_tb_op dis[$]);
    wk_iq_ref_entry keep_list[$];
    int unsigned issued_now;
    issued_now = 0;
    if (std_withdrawn) n_withdraw++;
    for (int unsigned i = 0; i < list.size(); i++) begin
      wk_iq_ref_entry e;
      bit main_issue;
      bit std_issue;
      bit main_sh0;
      bit std_sh0;
      e = list[i];
      main_issue = 1'b0;
      for (int unsigned p = 0; p < ports; p++) begin
        if ((gnt_main[p] == int'(i)) && iss_valid[p]) main_issue = 1'b1;
        if ((gnt_main[p] == int'(i)) && !iss_valid[p] && !kills(e, cyc)) n_cancel_at_select++;
      end
      std_issue = (gnt_std == int'(i)) && std_valid;
      if (main_issue && std_issue) n_both_halves++;
      main_sh0 = 1'b0;
      std_sh0  = 1'b0;
      for (int unsigned o = 0; o < operands; o++) begin
        if (e.main_needs(o)) main_sh0 = main_sh0 || e.shadow[o][0];
        else std_sh0 = e.shadow[o][0];
      end
      if (kills(e, cyc)) begin
        n_kill_entry++;
        continue;
      end
      if (main_issue) begin
        issued_now++;
        n_issue++;
        e.op.issues++;
        if (e.op.first_issue < 0) e.op.first_issue = cycle;
      end
      // Main half
      if (e.main_spec) begin
        e.main_spec = 1'b0;
        e.main_pend = cyc.cancel && main_sh0;
        if (e.main_pend) begin
          n_replay++;
          e.op.replays++;
        end
      end else if (main_issue) begin
        if (ish_main[i][1]) begin
          e.main_spec = 1'b1;
          n_spec_issue++;
        end else begin
          e.main_pend = 1'b0;
        end
      end
      // Data half
      if (e.std_spec) begin
        e.std_spec = 1'b0;
        e.std_pend = cyc.cancel && std_sh0;
        if (e.std_pend) n_replay++;
      end else if (std_issue) begin
        if (ish_std[i][1]) e.std_spec = 1'b1;
        else e.std_pend = 1'b0;
      end
      // Operands
      for (int unsigned o = 0; o < operands; o++) begin
        bit keep;
        bit wake;
        bit wake_sh1;
        keep = e.ready[o] && !(e.shadow[o][0] && cyc.cancel);
        wake = 1'b0;
        wake_sh1 = 1'b0;
        for (int unsigned b = 0; b < WAKE_N; b++) begin
          if (wake_match(cyc.wake[b], e.op.tag[o]) && !(cyc.wake[b].shadow[0] && cyc.cancel)) begin
            wake = 1'b1;
            wake_sh1 = wake_sh1 || cyc.wake[b].shadow[1];
          end
        end
        e.ready[o]  = keep || wake;
        e.shadow[o] = {1'b0, (keep && e.shadow[o][1]) || wake_sh1};
      end
      if (cyc.br.valid) e.mask[cyc.br.br_tag] = 1'b0;
      if (e.main_pend || e.std_pend) keep_list.push_back(e);
      else e.op.done = 1'b1;
    end
    if (issued_now > 1) n_multi_issue++;
    list = keep_list;
    // Dispatch: accepted slots in slot order, younger than every entry held.
    foreach (dis[k]) begin
      wk_iq_ref_entry e;
      int unsigned n;
      int unsigned first;
      int unsigned second;
      int unsigned port;
      wk_br_mask_t mask;
      class_ports(dis[k].uop.fu, n, first, second);
      if (n == 0) $fatal(1, "tb_iq: %s sent to queue %0d that has no port for it", dis[k].str(), q);
      port = first;
      if (n == 2) begin
        if (toggle[dis[k].uop.fu]) port = second;
        toggle[dis[k].uop.fu] = !toggle[dis[k].uop.fu];
      end
      mask = dis[k].uop.br_mask;
      if (cyc.br.valid) mask[cyc.br.br_tag] = 1'b0;
      e = new(dis[k], port, has_std && takes_sq(dis[k].uop.op), mask);
      list.push_back(e);
    end
    if (list.size() > entries) $fatal(1, "tb_iq: queue %0d overfilled by the stimulus", q);
    free_q = entries - list.size();
    if (free_q == 0) n_full++;
  endfunction

  // A queued op names register t (a source) or writes it
  function bit refers(wk_isu_tag_t t);
    foreach (list[i]) begin
      for (int unsigned o = 0; o < operands; o++) if (list[i].op.tag[o] == t) return 1'b1;
      if (list[i].op.uop.rd_we && (list[i].op.uop.rd_fp == t.fp) && (list[i].op.uop.pdst == t.preg))
        return 1'b1;
    end
    return 1'b0;
  endfunction
endclass
