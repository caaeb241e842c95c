// wk_pmu_tb_units.svh: included by tb_pmu. The model of the core's units: each part advances
// only on an edge of its gated clock (env_step), drives the idle and busy flags of wk_pmu
// (drive_flags) and fails the test when work reaches a unit on an edge its gate blocked.

task automatic env_reset();
  prog = PWork;
  dec_i = 0;
  dec_f = 0;
  dec_m = 0;
  rob_cnt = 0;
  comp_cnt = 0;
  isu_i = 0;
  isu_f = 0;
  isu_m = 0;
  exu_cnt = 0;
  fpu_cnt = 0;
  lsq_cnt = 0;
  lsu_pipe = 0;
  mshr_cnt = 0;
  mshr_until = 0;
  sb_cnt = 0;
  st_wait = 0;
  dirty = 0;
  walk_req = 0;
  walk_cnt = 0;
  pf_trig = 0;
  pf_cnt = 0;
  imiss = 0;
  imiss_until = 0;
  bus_until = 0;
  cl_active = 0;
  cl_given = 0;
  cl_cnt = 0;
  swp_cnt = 0;
  hrq_cnt = 0;
  hlt_cnt = 0;
  sba_st = 0;
  sba_until = 0;
  irq_s1 = '0;
  irq_s2 = '0;
  irq_en = 4'(rnd(16));
  req_pending = 0;
  rel_pending = 0;
  seen_req = 0;
  seen_drained = 0;
  seen_done = 0;
  expect_deny = 0;
endtask

// Unit flags from the unit model (driven 1 ns after an edge, stable through the cycle).
task automatic drive_flags();
  bit disp;
  disp = !dis_stop && prog != PWfiHead;
  wake = ((irq_s2 & irq_en) != '0) || (swp_cnt != 0);
  haltreq = hrq_cnt != 0;
  halted = hlt_cnt != 0;
  sba_valid = sba_st == 1;
  wfi_idle = prog == PWfiHead;
  rob_empty = rob_cnt == 0 && prog != PWfiHead;
  isu_idle = (isu_i + isu_f + isu_m) == 0;
  exu_idle = exu_cnt == 0;
  ifu_idle = imiss == 0;
  lsu_busy = lsu_pipe != 0 || sb_cnt != 0 || lsq_cnt != 0;
  dc_busy = mshr_cnt != 0 || cl_active;
  biu_idle = imiss == 0 && mshr_cnt == 0 && cyc >= bus_until;
  // Busy at least a cycle before the work reaches the unit's first register.
  fpu_busy = fpu_cnt != 0 || isu_f != 0 || (disp && dec_f != 0);
  pf_busy = pf_trig || pf_cnt != 0;
  mmu_busy = walk_req || walk_cnt != 0;
  lsq_busy = lsq_cnt != 0 || sb_cnt != 0 || (disp && dec_m != 0);
endtask

// One edge of the unit model; e[] tells which gated clocks ticked at this edge.
task automatic env_step(bit [NumClk-1:0] e);
  int n;
  int k;
  // Free-running side: the CSR synchronizers, bus responses, interrupt lines.
  irq_s2 = irq_s1;
  irq_s1 = irq_lines;
  if (swp_cnt != 0) swp_cnt--;
  if (hrq_cnt != 0) hrq_cnt--;
  if (hlt_cnt != 0) hlt_cnt--;
  // Halt requests at random times, also in light idle (a wake of its own).
  if (hrq_cnt == 0 && chance(prog == PWfiHead ? 300 : 3000)) hrq_cnt = 1 + rnd(20);
  for (int i = 0; i < 4; i++) begin
    if (irq_hold[i] != 0) begin
      irq_hold[i]--;
      if (irq_hold[i] == 0) irq_lines[i] = 1'b0;
    end else if (chance(3000)) begin
      irq_lines[i] = 1'b1;
      irq_hold[i]  = 3 + rnd(60);
    end
  end
  // Debug Module system bus access (free clock): a request is granted at an edge with the
  // hold low (the bus interface's rule), then the bus is busy until its response.
  if (sba_st == 1 && !smp_hold) begin
    sba_st = 2;
    sba_until = cyc + 2 + rnd(25);
    if (bus_until < sba_until) bus_until = sba_until;
  end else if (sba_st == 2 && cyc >= sba_until) sba_st = 0;
  else if (sba_st == 0 && chance((st == SQuiet || st == SStopped) ? 100 : 2000)) sba_st = 1;
  // Back end (clk_be): dispatch, issue, execute, commit, WFI.
  if (e[1]) begin
    if (chance(500)) irq_en = 4'(rnd(16));
    if (!smp_stop && prog != PWfiHead) begin
      if ((dec_f != 0 && !e[3]) || (dec_m != 0 && !e[6]))
        fail("work dispatched to a unit on an edge its gate blocked");
      rob_cnt += dec_i + dec_f + dec_m;
      isu_i += dec_i;
      isu_f += dec_f;
      isu_m += dec_m;
      lsq_cnt += dec_m;
      dec_i = 0;
      dec_f = 0;
      dec_m = 0;
    end
    n = rnd(isu_i + 1);
    isu_i -= n;
    exu_cnt += n;
    n = rnd(isu_f + 1);
    if (n != 0 && !e[3]) fail("FP op issued on an edge the FPU's gate blocked");
    isu_f -= n;
    fpu_cnt += n;
    n = rnd(isu_m + 1);
    isu_m -= n;
    lsu_pipe += n;
    n = rnd(exu_cnt + 1);
    exu_cnt -= n;
    comp_cnt += n;
    n = rnd(4);
    if (n > comp_cnt) n = comp_cnt;
    // Completed stores among the committed ops become committed stores (same LSQ entry);
    // when every completed op is a store, every committed op is one.
    k = (st_wait >= comp_cnt) ? n : rnd(n + 1);
    if (k > st_wait) k = st_wait;
    if (k > n) k = n;
    if (k != 0 && !e[6]) fail("store committed on an edge the LSQ's gate blocked");
    st_wait -= k;
    sb_cnt += k;
    rob_cnt -= n;
    comp_cnt -= n;
    case (prog)
      PWork: begin
        if (chance(300)) prog = PWfiPend;
        else if (dec_i + dec_f + dec_m == 0 && !chance(4)) begin
          dec_i = rnd(3);
          dec_f = chance(4) ? 1 : 0;
          dec_m = chance(3) ? 1 : 0;
        end
      end
      // Ops before the WFI still dispatch; nothing new is decoded.
      PWfiPend: if (rob_cnt == 0 && dec_i + dec_f + dec_m == 0) prog = PWfiHead;
      PWfiHead: if (smp_wake) prog = PWork;
      default:  prog = PWork;
    endcase
  end
  // Front end (clk_fe): I-cache misses and prefetch triggers while fetching.
  if (e[0]) begin
    if (imiss != 0 && cyc >= imiss_until) imiss = 0;
    else if (imiss == 0 && prog == PWork && !smp_stop && chance(40)) begin
      imiss = 1;
      imiss_until = cyc + 4 + rnd(30);
    end
    // The prediction unit keeps predicting past a waiting WFI: a trigger can come at the
    // edge that closes the gates and is then held until the wake.
    if (((prog == PWork && !smp_stop) || prog == PWfiHead) && !pf_trig && chance(60)) pf_trig = 1;
  end
  // Prefetcher (clk_pf).
  if (e[4]) begin
    if (pf_trig) begin
      pf_trig = 0;
      pf_cnt  = 1 + rnd(8);
    end else if (pf_cnt != 0) pf_cnt--;
  end
  // FPU (clk_fpu).
  if (e[3] && fpu_cnt != 0 && chance(3)) begin
    fpu_cnt--;
    comp_cnt++;
  end
  // LSU pipeline and D-cache (clk_mem), queues (clk_lsq).
  if (e[2]) begin
    if (lsu_pipe != 0 && chance(2)) begin
      if (!e[6]) fail("memory op left the LSQ on an edge its gate blocked");
      lsu_pipe--;
      // A load leaves the LSQ when it completes, a store when it is written to the cache.
      if (chance(3)) begin
        st_wait++;
        comp_cnt++;
      end else begin
        lsq_cnt--;
        if (chance(4)) begin
          mshr_cnt++;
          mshr_until = cyc + 5 + rnd(40);
        end else comp_cnt++;
      end
      if (chance(8)) walk_req = 1;
    end
    if (mshr_cnt != 0 && cyc >= mshr_until) begin
      comp_cnt += mshr_cnt;
      mshr_cnt = 0;
    end
    if (sb_cnt != 0 && chance(2)) begin
      if (!e[6]) fail("store drained on an edge the LSQ's gate blocked");
      sb_cnt--;
      lsq_cnt--;
      if (chance(2)) dirty++;
    end
    // Clean engine: one answer per request.
    dclean_done = 1'b0;
    if (cl_active) begin
      if (cl_cnt == 0 && sb_cnt == 0) begin
        cl_active   = 0;
        cl_given    = 1;
        dclean_done = 1'b1;
        dirty       = 0;
      end else begin
        if (cl_cnt != 0) cl_cnt--;
        if (chance(4)) bus_until = cyc + 1 + rnd(30);
      end
    end else if (cl_given) begin
      if (!smp_req) cl_given = 0;
    end else if (smp_req) begin
      cl_active = 1;
      cl_cnt = chance(6) ? 100 + rnd(500) : dirty * (1 + rnd(3)) + rnd(4);
      if (cl_cnt >= 100) long_cleans++;
    end
  end
  // Walkers (clk_walk).
  if (e[5]) begin
    if (walk_req) begin
      walk_req = 0;
      walk_cnt = 2 + rnd(20);
    end else if (walk_cnt != 0) walk_cnt--;
  end
  drive_flags();
endtask
