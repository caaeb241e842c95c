// wk_pmu_tb_report.svh: included by tb_pmu. The end-of-test report (transition counts,
// cycles and resets per state, gated edges in light idle and STOPPED, Q-Channel answers)
// and the pass/fail judgement; the transitions of the sequencer table of doc/pmu.rst.

task automatic report();
  bit missing;
  int unsigned nreq;
  $display("[tb_pmu] transition counts (from -> to):");
  for (int i = 0; i < SNum; i++)
    for (int j = 0; j < SNum; j++)
      if (trans[i][j] != 0)
        $display("[tb_pmu]   %-9s -> %-9s %8d", st_name[i], st_name[j], trans[i][j]);
  missing = 0;
  nreq = 0;
  for (int i = 0; i < SNum; i++)
    for (int j = 0; j < SNum; j++)
      if (next_state_allowed(st_e'(i), st_e'(j))) begin
        nreq++;
        if (trans[i][j] == 0) begin
          $display("[tb_pmu] FAIL: transition %s -> %s never seen", st_name[i], st_name[j]);
          missing = 1;
        end
      end
  $display("[tb_pmu] cycles per state:");
  for (int i = 0; i < SNum; i++) $display("[tb_pmu]   %-9s %9d", st_name[i], visits[i]);
  $display("[tb_pmu] resets applied in each state:");
  for (int i = 0; i < SNum; i++) begin
    $display("[tb_pmu]   %-9s %6d", st_name[i], resets_in[i]);
    if (resets_in[i] == 0) begin
      $display("[tb_pmu] FAIL: no reset in state %s", st_name[i]);
      missing = 1;
    end
  end
  $display("[tb_pmu] light-idle cycles without wake %0d, gated-clock edges in them %0d",
           idle_cycles, idle_edges);
  $display("[tb_pmu] stopped cycles %0d, gated-clock edges in them %0d", stopped_cycles,
           stopped_edges);
  $display("[tb_pmu] accepts %0d, denials %0d (of which request with a wake pending %0d)", accepts,
           denies, wake_req_denied);
  $display("[tb_pmu] request and wake in the same cycle %0d, aimed wakes %0d, long cleans %0d",
           races, near_races, long_cleans);
  $display("[tb_pmu] races with the bus interface busy %0d", races_bus);
  $display("[tb_pmu] cycles with a system bus request waiting: QUIET %0d, STOPPED %0d", sba_quiet,
           sba_stopped);
  $display("[tb_pmu] light-idle entries with a prefetch trigger held %0d", held_trig);
  $display("[tb_pmu] requests denied for debug mode or a halt request alone %0d", halt_req_denied);
  $display("[tb_pmu] light-idle cycles with a halt request alone %0d", halt_wakes);
  $display("[tb_pmu] clean done and wake in the same cycle %0d", amb_clean_seen);
  $display("[tb_pmu] agent: %0d accepts, %0d denials", q_accepts, q_denies);
  if (idle_edges != 0 || stopped_edges != 0) begin
    $display("[tb_pmu] FAIL: gated clock ticked in light idle or the stopped state");
    errors++;
  end
  if (races_bus == 0 || accepts == 0 || denies == 0 || idle_cycles == 0 || halt_req_denied == 0
      || halt_wakes == 0 || sba_quiet == 0 || sba_stopped == 0 || held_trig == 0) begin
    $display("[tb_pmu] FAIL: a scenario was never produced");
    missing = 1;
  end
  foreach (kinds[k]) $display("[tb_pmu] mismatches in %s: %0d", k, kinds[k]);
  if (errors != 0 || missing) $fatal(1, "[tb_pmu] FAIL: %0d mismatches", errors);
  $display("[tb_pmu] PASS: %0d specified transitions seen, no mismatch", nreq);
endtask

// The transitions of the sequencer table of doc/pmu.rst.
function automatic bit next_state_allowed(st_e a, st_e b);
  case (a)
    SRun: return b == SStop || b == SDeny || b == SIdle;
    SIdle: return b == SRun || b == SStop;
    SStop: return b == SClean || b == SDeny;
    SClean: return b == SQuiet || b == SDenyWait;
    SQuiet: return b == SStopped || b == SDeny;
    SStopped: return b == SExit;
    SExit: return b == SRun;
    SDenyWait: return b == SDeny;
    SDeny: return b == SRun;
    default: return 0;
  endcase
endfunction
