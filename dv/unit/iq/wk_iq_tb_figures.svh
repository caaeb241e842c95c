// wk_iq_tb_figures: the throughput figures of the issue-queue test, from the first-issue
// cycles of the ops of a directed phase (as the reference model issued them, which the design
// matched cycle by cycle). Each figure is printed as "FIGURE <name> <value>" and compared with
// its target; a missed target fails the test.
class wk_iq_tb_figures;
  int unsigned fails;

  function new();
    fails = 0;
  endfunction

  // Issues per cycle over the span from the first to the last first-issue of the integer ops
  static function real rate(wk_iq_tb_op ops[$], int unsigned group_no, bit use_group);
    int first;
    int last;
    int unsigned n;
    first = -1;
    last = -1;
    n = 0;
    foreach (ops[i]) begin
      if (ops[i].q != Q_INT) continue;
      if (use_group && (ops[i].fig_group != group_no)) continue;
      if (ops[i].first_issue < 0) continue;
      if ((first < 0) || (ops[i].first_issue < first)) first = ops[i].first_issue;
      if (ops[i].first_issue > last) last = ops[i].first_issue;
      n++;
    end
    if (first < 0) return 0.0;
    return real'(n) / real'(last - first + 1);
  endfunction

  function void report(string name, real value, real target, bit at_least, bit checked, string why);
    bit ok;
    ok = at_least ? (value >= target - 1.0e-9) : (value <= target + 1.0e-9);
    $display("FIGURE %s %0.3f", name, value);
    if (!checked) begin
      $display("  target %0.3f not checked here: %s", target, why);
    end else if (ok) begin
      $display("  target %s %0.3f: met", at_least ? "at least" : "at most", target);
    end else begin
      $display("ERROR: FIGURE %s %0.3f misses its target (%s %0.3f)", name, value,
               at_least ? "at least" : "at most", target);
      fails++;
    end
  endfunction

  // Independent single-cycle ops (ALU, ALU, auipc): issues per cycle with dispatch feeding
  function void indep(wk_iq_tb_op ops[$]);
    report("iq_int_indep_ipc", rate(ops, 0, 1'b0), 3.0, 1'b1, DECODE_W >= 3,
           "dispatch is narrower than three in this configuration (see iq_int_burst_ipc)");
  endfunction

  // Bursts: a full queue of independent ops woken together by one divide
  function void burst(wk_iq_tb_op ops[$], int unsigned bursts);
    real sum_n;
    real sum_span;
    sum_n = 0.0;
    sum_span = 0.0;
    for (int unsigned b = 1; b <= bursts; b++) begin
      int first;
      int last;
      int unsigned n;
      first = -1;
      last = -1;
      n = 0;
      foreach (ops[i]) begin
        if ((ops[i].fig_group != b) || (ops[i].first_issue < 0)) continue;
        if ((first < 0) || (ops[i].first_issue < first)) first = ops[i].first_issue;
        if (ops[i].first_issue > last) last = ops[i].first_issue;
        n++;
      end
      if (first >= 0) begin
        sum_n += real'(n);
        sum_span += real'(last - first + 1);
      end
    end
    report("iq_int_burst_ipc", (sum_span > 0.0) ? sum_n / sum_span : 0.0, 3.0, 1'b1, 1'b1, "");
  endfunction

  // Dependent chain of single-cycle ops: issues per cycle along the chain
  function void chain(wk_iq_tb_op ops[$]);
    int first;
    int last;
    int unsigned n;
    first = -1;
    last = -1;
    n = 0;
    foreach (ops[i]) begin
      if (ops[i].first_issue < 0) continue;
      if ((first < 0) || (ops[i].first_issue < first)) first = ops[i].first_issue;
      if (ops[i].first_issue > last) last = ops[i].first_issue;
      n++;
    end
    report("iq_dep_chain_ipc", (n > 1) ? real'(n - 1) / real'(last - first) : 0.0, 1.0, 1'b1, 1'b1,
           "");
  endfunction

  // Load, then a dependent ALU op: cycles from the load's select to the dependent's select
  function void load_use(wk_iq_tb_op ops[$]);
    real sum;
    int unsigned n;
    int worst;
    wk_iq_tb_op ld;
    sum = 0.0;
    n = 0;
    worst = 0;
    ld = null;
    foreach (ops[i]) begin
      if (ops[i].q == Q_MEM) begin
        ld = ops[i];
      end else if ((ld != null) && (ld.first_issue >= 0) && (ops[i].first_issue >= 0)) begin
        int d;
        d = ops[i].first_issue - ld.first_issue;
        sum += real'(d);
        if (d > worst) worst = d;
        n++;
        ld = null;
      end
    end
    report("iq_load_use_cycles", (n > 0) ? sum / real'(n) : 99.0, 3.0, 1'b0, 1'b1, "");
    report("iq_load_use_cycles_worst", real'(worst), 3.0, 1'b0, n > 0, "no load issued");
  endfunction
endclass
