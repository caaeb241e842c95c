// tb_mmu_cov: functional coverage of the MMU unit testbench (doc/testplan.rst, MMU unit
// tests): the result of each checked lookup by port, kind, reason and page size; walks by
// length and walk-cache hit; and the events merge (two TLBs answered by one walk), generation
// drop (a walk in flight at an sfence.vma or satp write), both walkers busy, out-of-order PTE
// answers, bus errors and each sfence.vma form; the outcomes of the walkers' D-cache port by
// op (read, A/D update), walker and phase (menvcfg.ADUE 0 or 1). Sampled by tb_mmu through
// the functions below.
// Built with Verilator's --coverage-user; the counters beside the covergroups let the test
// fail when a bin was never reached (Verilator's get_coverage() returns zero).
module tb_mmu_cov
  import tb_mmu_pkg::*;
;

  int unsigned port;
  res_kind_e kind;
  why_e why;
  int unsigned level;
  int unsigned reads;
  bit wc_hit;
  cov_ev_e ev;
  int unsigned dc_adue;
  int unsigned dc_walker;
  int unsigned dc_kind;
  int unsigned dc_out;

  int unsigned why_cnt[WhyN];
  int unsigned size_cnt[3];
  int unsigned port_kind_cnt[3][3];
  int unsigned ev_cnt[EvN];
  int unsigned dc_cnt[2][2][2][DcOutN];  // ADUE, walker, op kind, outcome

  covergroup cg_result;
    cp_port: coverpoint port {bins itlb = {0}; bins probe = {1}; bins dtlb = {2};}
    cp_kind: coverpoint kind {
      bins ok = {ResOk}; bins pf = {ResPageFault}; bins af = {ResAccessFault};
    }
    cp_why: coverpoint why {bins w[] = {[WhyOk : WhyBareUpper]};}
    x_port_kind: cross cp_port, cp_kind;
  endgroup

  covergroup cg_size;
    cp_level: coverpoint level {bins p4k = {0}; bins p2m = {1}; bins p1g = {2};}
  endgroup

  covergroup cg_walk;
    cp_reads: coverpoint reads {bins one = {1}; bins two = {2}; bins three = {3};}
    cp_wc: coverpoint wc_hit;
  endgroup

  covergroup cg_event;
    cp_ev: coverpoint ev {bins e[] = {[EvMerge : EvSecondFence]};}
  endgroup

  covergroup cg_dc;
    cp_adue: coverpoint dc_adue {bins svade = {0}; bins svadu = {1};}
    cp_walker: coverpoint dc_walker {bins w[] = {[0 : 1]};}
    cp_kind: coverpoint dc_kind {bins rd = {DcOpRd}; bins ad = {DcOpAd};}
    cp_out: coverpoint dc_out {bins o[] = {[0 : DcOutN - 1]};}
    x_dc: cross cp_adue, cp_walker, cp_kind, cp_out;
  endgroup

  cg_result u_cg_result = new;
  cg_size   u_cg_size = new;
  cg_walk   u_cg_walk = new;
  cg_event  u_cg_event = new;
  cg_dc     u_cg_dc = new;

  function automatic void sample_dc(bit adue, int unsigned w, int unsigned kind, int unsigned o);
    dc_adue = adue;
    dc_walker = w;
    dc_kind = kind;
    dc_out = o;
    dc_cnt[adue][w][kind][o]++;
    u_cg_dc.sample();
  endfunction

  // The outcomes the interface defines for an op: a read DATA, MEM, ALIAS (only with a synonym
  // bit), RETRY, WAIT, FAULT; an update RETRY, WAIT, FAULT, DONE, CHANGED
  function automatic bit dc_defined(int unsigned kind, int unsigned o, bit has_syn);
    if (kind == DcOpRd) return (o <= 5) && (o != 2 || has_syn);
    return o >= 3;
  endfunction

  function automatic void sample_result(int unsigned p, res_t r);
    port = p;
    kind = r.kind;
    why  = r.why;
    why_cnt[r.why]++;
    port_kind_cnt[p][r.kind]++;
    u_cg_result.sample();
    if (r.kind == ResOk) begin
      level = r.level;
      size_cnt[r.level]++;
      u_cg_size.sample();
    end
  endfunction

  function automatic void sample_walk(int unsigned n, bit hit);
    reads  = n;
    wc_hit = hit;
    u_cg_walk.sample();
  endfunction

  function automatic void sample_event(cov_ev_e e);
    ev = e;
    ev_cnt[e]++;
    u_cg_event.sample();
  endfunction

  function automatic string ev_name(cov_ev_e e);
    case (e)
      EvMerge: return "merge";
      EvGenDrop: return "generation drop";
      EvBothBusy: return "both walkers busy";
      EvOutOfOrder: return "out-of-order PTE answer";
      EvBusErr: return "PTE bus error";
      EvWcHit: return "walk-cache hit";
      EvSfAll: return "sfence.vma x0,x0";
      EvSfAsid: return "sfence.vma x0,asid";
      EvSfVa: return "sfence.vma va,x0";
      EvSfVaAsid: return "sfence.vma va,asid";
      EvSatp: return "satp write";
      EvSecondFence: return "second sfence.vma before commit";
      default: return "?";
    endcase
  endfunction

  // Print every counter; return the number of bins never reached
  function automatic int unsigned report(bit two_walkers, bit has_syn);
    int unsigned holes;
    string kinds[3];
    holes = 0;
    kinds = '{"ok", "page fault", "access fault"};
    for (int unsigned w = 0; w < WhyN; w++) begin
      $display("COVER result %-32s %0d", why_name(why_e'(w)), why_cnt[w]);
      if (why_cnt[w] == 0) holes++;
    end
    for (int unsigned s = 0; s < 3; s++) begin
      $display("COVER page size %s %0d", s == 0 ? "4K" : s == 1 ? "2M" : "1G", size_cnt[s]);
      if (size_cnt[s] == 0) holes++;
    end
    for (int unsigned p = 0; p < 3; p++) begin
      for (int unsigned k = 0; k < 3; k++) begin
        $display("COVER port %s %-12s %0d", p == 0 ? "itlb " : p == 1 ? "probe" : "dtlb ",
                 kinds[k], port_kind_cnt[p][k]);
        if (port_kind_cnt[p][k] == 0) holes++;
      end
    end
    for (int unsigned e = 0; e < EvN; e++) begin
      $display("COVER event %-32s %0d", ev_name(cov_ev_e'(e)), ev_cnt[e]);
      if (ev_cnt[e] == 0 && (two_walkers || (e != EvBothBusy && e != EvOutOfOrder))) holes++;
    end
    // D-cache outcomes: reads in both phases, updates with ADUE set, every walker
    for (int unsigned a = 0; a < 2; a++) begin
      for (int unsigned w = 0; w < (two_walkers ? 2 : 1); w++) begin
        for (int unsigned k = 0; k < 2; k++) begin
          if (k == DcOpAd && a == 0) continue;
          for (int unsigned o = 0; o < DcOutN; o++) begin
            if (!dc_defined(k, o, has_syn)) continue;
            $display("COVER dcache ADUE %0d walker %0d %-6s %-8s %0d", a, w,
                     k == DcOpRd ? "read" : "update", dc_out_name(o), dc_cnt[a][w][k][o]);
            if (dc_cnt[a][w][k][o] == 0) holes++;
          end
        end
      end
    end
    return holes;
  endfunction

endmodule
