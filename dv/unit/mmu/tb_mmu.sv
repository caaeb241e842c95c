// tb_mmu: unit testbench of wk_mmu (doc/testplan.rst, MMU unit tests) as the core connects it,
// against the reference model tb_mmu_ref (Sv39, PMP and sfence.vma from the privileged
// specification and doc/mmu.rst; expected values never come from the design). Agents: fetch
// (ITLB port 0, reissued every cycle until it hits or faults, as the F2 replay loop does),
// fetch-directed probes (ITLB port 1), loads and stores (DTLB, a pool of four ops looked up in
// random order, each until it hits or faults, as LSU replays do), the CSR state (privilege,
// MPRV/MPP, SUM, MXR, satp with three ASIDs and Bare, PMP), sfence.vma (all four rs1/rs2
// forms, operands in M1 then the commit pulse, flush before, with or after it, two fences in
// flight), flushes of every kind, the walkers' memory (tb_mmu_mem: backpressure, random
// latency, out-of-order answers, bus errors by address range) and the D-cache's walker port
// (tb_mmu_dc: every outcome of PTE reads and A/D updates over the same memory image), with
// menvcfg.ADUE per phase and the A/D updates checked (tb_mmu_adchk). The walkers' clock is
// gated by mmu_pmu_busy_o through the common-cell clock gate, as in the core.
// Random phases (+phases, +requests) each draw a PMP configuration, bus-error ranges and
// memory timing, then run fetches, probes, loads and stores over random page tables
// (tb_mmu_ptgen) while PTEs are rewritten and sfence.vma, satp writes, CSR changes and flushes
// happen at random; every lookup result that is not a miss must be one the model allows.
// Directed trials force a satp write and each sfence.vma form at every cycle of a walk, from
// the first lookup to one cycle after the fill, for the DTLB and the ITLB, over the memory
// path, the D-cache path and a walk ending in an A/D update: the answer after it must be the
// new state's; an A/D update answered DCW_FAULT must end in an access fault. Watchdogs fail
// a request unanswered for 4000 cycles and a walker clock enable that stays high with nothing
// to do. Prints the walk latency and hit rates.
module tb_mmu;

  import wk_pkg::*;
  import wk_mmu_pkg::*;
  import tb_mmu_pkg::*;

  localparam int unsigned NWalk = wk_cfg_pkg::WALKERS;
  localparam int unsigned Regions = wk_cfg_pkg::PMP_REGIONS;
  localparam int unsigned Watchdog = 4000;
  localparam int unsigned DPool = 4;
  // The D-cache has a synonym bit (its index reaches above the 4 KiB page offset)
  localparam bit HasSyn = wk_dc_pkg::DC_VIDX_W > 12;

  // ---------------------------------------------------------------------------------------
  // Clock, reset, design
  // ---------------------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clk_walk;
  always #5 clk = ~clk;

  wk_csr_state_t                                                 csr_state;
  logic                   [         Regions-1:0][           7:0] pmp_cfg;
  logic                   [         Regions-1:0][PMP_WORD_W-1:0] pmp_addr;
  wk_flush_t                                                     flush;
  wk_tlb_req_t            [                 1:0]                 itlb_req;
  wk_tlb_rsp_t            [                 1:0]                 itlb_rsp;
  wk_tlb_req_t                                                   dtlb_req;
  wk_tlb_rsp_t                                                   dtlb_rsp;
  logic                                                          sf_valid;
  wk_sfence_t                                                    sf_ops;
  logic                                                          sf_commit;
  logic                   [           NWalk-1:0]                 walk_valid;
  logic                   [           NWalk-1:0]                 walk_ready;
  wk_paddr_t              [           NWalk-1:0]                 walk_paddr;
  logic                   [           NWalk-1:0]                 walk_rsp_valid;
  wk_dev_rsp_t            [           NWalk-1:0]                 walk_rsp;
  wk_events_t                                                    events;
  logic                                                          busy;
  // The walkers' D-cache port, answered by the model of the cache (tb_mmu_dc)
  logic                                                          dcw_valid;
  wk_dc_pkg::wk_dcw_req_t                                        dcw_req;
  logic                                                          dcw_ready;
  wk_dc_pkg::wk_dcw_rsp_t [wk_dc_pkg::DCW_N-1:0]                 dcw_rsp;
  logic                                                          dcw_wake;
  logic                                                          adue;
  logic                                                          dtlb_oldest;
  wk_fetch_pmp_t                                                 itlb_pmp;

  wk_clock_gate u_cg_walk (
      .clk_i    (clk),
      .en_i     (busy),
      .test_en_i(1'b0),
      .clk_o    (clk_walk)
  );

  wk_mmu u_dut (
      .clk_i                 (clk),
      .clk_walk_i            (clk_walk),
      .rst_ni                (rst_n),
      .csr_state_i           (csr_state),
      .csr_mmu_pmp_cfg_i     (pmp_cfg),
      .csr_mmu_pmp_addr_i    (pmp_addr),
      .rob_flush_i           (flush),
      .ifu_mmu_itlb_req_i    (itlb_req),
      .mmu_ifu_itlb_rsp_o    (itlb_rsp),
      .lsu_mmu_dtlb_req_i    (dtlb_req),
      .mmu_lsu_dtlb_rsp_o    (dtlb_rsp),
      .lsu_mmu_sfence_valid_i(sf_valid),
      .lsu_mmu_sfence_i      (sf_ops),
      .rob_mmu_sfence_i      (sf_commit),
      .csr_mmu_adue_i        (adue),
      .mmu_ifu_itlb_pmp_o    (itlb_pmp),
      .lsu_mmu_dtlb_oldest_i (dtlb_oldest),
      .mmu_dc_walk_valid_o   (dcw_valid),
      .mmu_dc_walk_req_o     (dcw_req),
      .dc_mmu_walk_ready_i   (dcw_ready),
      .dc_mmu_walk_rsp_i     (dcw_rsp),
      .dc_mmu_walk_wake_i    (dcw_wake),
      .mmu_biu_walk_valid_o  (walk_valid),
      .biu_mmu_walk_ready_i  (walk_ready),
      .mmu_biu_walk_paddr_o  (walk_paddr),
      .biu_mmu_walk_valid_i  (walk_rsp_valid),
      .biu_mmu_walk_rsp_i    (walk_rsp),
      .mmu_csr_events_o      (events),
      .mmu_pmu_busy_o        (busy)
  );

  tb_mmu_cov u_cov ();

  // ---------------------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------------------
  tb_mmu_image img;
  tb_mmu_ref   ref_m;
  tb_mmu_ptgen gen;
  tb_mmu_mem   mem;
  tb_mmu_dc    dc;
  tb_mmu_adchk adchk;

  u64_t        cyc;
  int unsigned seed;
  int unsigned errors;
  int unsigned checks;
  ctx_t        ctx;
  bit          mprv;
  int unsigned mpp;

  // A lookup in flight (the ITLB answers in the next cycle)
  typedef struct {
    bit          valid;
    u64_t        va;
    int unsigned kind;
    int unsigned size;
    ctx_t        ctx;
    u64_t        cycle;
    int          slot;
  } look_t;

  // Fetch agent (ITLB port 0)
  bit             f_on;
  bit             f_busy;
  u64_t           f_va;
  u64_t           f_start;
  bit             f_missed;
  look_t          f_look;
  look_t          f_look_next;
  // Probe agent (ITLB port 1)
  bit             p_on;
  look_t          p_look;
  look_t          p_look_next;
  // Load/store agent (DTLB)
  bit             d_on;
  bit             d_busy                                                                    [DPool];
  u64_t           d_va                                                                      [DPool];
  int unsigned    d_kind                                                                    [DPool];
  int unsigned    d_size                                                                    [DPool];
  u64_t           d_start                                                                   [DPool];
  bit             d_missed                                                                  [DPool];
  look_t          d_look;
  // Random control (PTE rewrites, sfence.vma, satp, CSR changes, flushes)
  bit             ctl_on;
  u64_t           hot                                                                       [    $];

  // Actions for the next cycle, from the random control or a directed trial
  bit             act_sf_ops;
  wk_sfence_t     act_sf_val;
  bit             act_commit;
  bit             act_flush;
  wk_flush_kind_e act_flush_kind;
  bit             act_satp;
  int unsigned    act_satp_asid;
  int unsigned    act_satp_mode;
  u64_t           act_satp_root;  // a root other than the ASID's own (0: the ASID's root)
  // sfence.vma in flight: operands sent, commit pending
  int unsigned    sf_pend;
  fence_t         sf_q                                                                      [    $];
  u64_t           sf_commit_at;
  int unsigned    sf_flush_when;  // 0 with the pulse, 1 the cycle before, 2 the cycle after
  bit             sf_manual;  // commit only when act_commit says so (directed trials)
  bit             flush_next;

  // Directed lookups (override the agents)
  bit             dir_on;
  string          dir_text;  // the directed trial in progress, for error reports
  bit             dir_fetch;
  bit             dir_both;
  u64_t           dir_va;
  bit             dir_store;  // the DTLB lookups are stores of the oldest op
  bit             dir_got;
  bit             dir_got_af;  // the answer is an access fault
  u64_t           dir_got_cycle;
  int unsigned    dir_got_port;

  // Statistics
  int unsigned    n_requests;
  int unsigned    n_req_first_hit;
  int unsigned    n_lookups                                                                 [    3];
  int unsigned    n_lookup_hits                                                             [    3];
  int unsigned    n_missed_reqs;
  u64_t           miss_latency;
  u64_t           last_itlb_res_cycle;
  u64_t           last_itlb_res_page;
  u64_t           last_dtlb_res_cycle;
  u64_t           last_dtlb_res_page;
  int unsigned    last_ooo;
  int unsigned    last_err;
  bit             last_both;
  int unsigned    busy_high_idle;

  // ---------------------------------------------------------------------------------------
  // Context
  // ---------------------------------------------------------------------------------------
  function automatic void set_ctx_csr();
    csr_state            = '0;
    csr_state.priv       = wk_priv_e'(ctx.priv[1:0]);
    csr_state.ld_st_priv = wk_priv_e'(ctx.ld_st_priv[1:0]);
    csr_state.sum        = ctx.sum;
    csr_state.mxr        = ctx.mxr;
    csr_state.satp_mode  = ctx.satp_mode[3:0];
    csr_state.satp_asid  = ctx.asid[15:0];
    csr_state.satp_ppn   = ctx.root_ppn[43:0];
    adue                 = ctx.adue;
  endfunction

  // mstatus.MPRV selects MPP for loads and stores in M mode (MPRV is clear below M)
  function automatic void update_ld_st_priv();
    if (ctx.priv != PrivM) mprv = 1'b0;
    ctx.ld_st_priv = (ctx.priv == PrivM && mprv) ? mpp : ctx.priv;
  endfunction

  function automatic void random_csr();
    int unsigned p;
    p = $urandom_range(99);
    ctx.priv = (p < 48) ? PrivS : (p < 94) ? PrivU : PrivM;
    mprv = 1'($urandom_range(1));
    p = $urandom_range(2);
    mpp = (p == 0) ? PrivU : (p == 1) ? PrivS : PrivM;
    ctx.sum = $urandom_range(99) < 40;
    ctx.mxr = $urandom_range(99) < 30;
    update_ld_st_priv();
  endfunction

  function automatic void set_satp(int unsigned a, int unsigned mode);
    ctx.satp_mode = mode;
    ctx.asid = gen.asid[a];
    ctx.root_ppn = gen.root[a];
  endfunction

  function automatic void drive_pmp();
    for (int unsigned i = 0; i < Regions; i++) begin
      pmp_cfg[i]  = ref_m.pmp.cfg[i];
      pmp_addr[i] = ref_m.pmp.addr[i][PMP_WORD_W-1:0];
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------------------
  function automatic string ctx_text(ctx_t c);
    return $sformatf(
        "priv %0d ld/st priv %0d SUM %0d MXR %0d satp mode %0d ASID %04h root %0h",
        c.priv,
        c.ld_st_priv,
        c.sum,
        c.mxr,
        c.satp_mode,
        c.asid,
        c.root_ppn
    );
  endfunction

  function automatic string port_name(int unsigned p);
    return (p == 0) ? "ITLB port 0" : (p == 1) ? "ITLB port 1 (probe)" : "DTLB";
  endfunction

  // Check one result against the model; resolved: it is not a miss
  function automatic bit check(int unsigned port, look_t l, wk_tlb_rsp_t rsp);
    res_t allowed[$];
    bit miss_ok;
    res_kind_e got;
    int match;
    string s;
    ref_m.expect_lookup(l.va, l.kind, l.size, l.ctx, l.cycle, allowed, miss_ok);
    checks++;
    n_lookups[port]++;
    if (l.cycle >= mem.trace_from && l.cycle <= mem.trace_to)
      $display(
          "%0d: %s VA %016h kind %0d ASID %04h priv %0d: miss %0d pf %0d af %0d pa %014h",
          l.cycle,
          port_name(
              port
          ),
          l.va,
          l.kind,
          l.ctx.asid,
          port == 2 ? l.ctx.ld_st_priv : l.ctx.priv,
          rsp.miss,
          rsp.page_fault,
          rsp.access_fault,
          rsp.paddr
      );
    if (rsp.miss) begin
      if (port != 1) adchk.note_miss(l.va, l.kind, l.ctx, l.cycle);
      if (!miss_ok) begin
        errors++;
        if (errors <= 20)
          $display(
              "%0d: ERROR %s: miss, expected %s (VA %016h kind %0d size %0d, %s)",
              l.cycle,
              port_name(
                  port
              ),
              res_text(
                  allowed[0]
              ),
              l.va,
              l.kind,
              l.size,
              ctx_text(
                  l.ctx
              )
          );
      end
      return 1'b0;
    end
    n_lookup_hits[port]++;
    got   = rsp.page_fault ? ResPageFault : rsp.access_fault ? ResAccessFault : ResOk;
    match = -1;
    if (!(rsp.page_fault && rsp.access_fault)) begin
      foreach (allowed[i]) begin
        if (allowed[i].kind == got && (got != ResOk || allowed[i].paddr == 64'(rsp.paddr))) begin
          match = i;
          break;
        end
      end
    end
    if (match < 0) begin
      errors++;
      if (errors <= 20) begin
        s = "";
        foreach (allowed[i]) s = {s, "\n      allowed: ", res_text(allowed[i])};
        if (miss_ok) s = {s, "\n      allowed: miss"};
        $display(
            "%0d: ERROR seed %0d %s%s: VA %016h kind %0d size %0d, %s\n      got: %s%s", l.cycle,
            seed, port_name(port), dir_on ? dir_text : "", l.va, l.kind, l.size, ctx_text(l.ctx),
            rsp.page_fault && rsp.access_fault ? "page and access fault" : got == ResOk ? $sformatf
            ("pa %014h", rsp.paddr) : got == ResPageFault ? "page fault" : "access fault", s);
        dump_walk(l.va, l.ctx);
      end
      return 1'b1;
    end
    u_cov.sample_result(port, allowed[match]);
    return 1'b1;
  endfunction

  // The PTEs of the walk of va with the current memory (mismatch reports)
  function automatic void dump_walk(u64_t va, ctx_t c);
    u64_t tbl_ppn;
    u64_t pa;
    u64_t pte;
    tbl_ppn = c.root_ppn;
    for (int lvl = 2; lvl >= 0; lvl--) begin
      pa  = tbl_ppn * PageBytes + ((va >> (12 + 9 * lvl)) & 9'h1FF) * PteBytes;
      pte = img.read(pa);
      $display("      level %0d PTE at %014h = %016h (%0d versions)%s%s", lvl, pa, pte,
               img.hist.exists(pa) ? img.hist[pa].size() : 0, img.bus_err(pa) ? ", bus error" : "",
               ref_m.pte_pmp_ok(pa) ? "" : ", PMP fails");
      if (!tb_mmu_ref::is_pointer(pte)) break;
      tbl_ppn = (pte & PtePpnMask) >> 10;
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Agents: one cycle of inputs (drive) and of outputs (sample)
  // ---------------------------------------------------------------------------------------
  function automatic u64_t pick_va(int unsigned kind);
    u64_t va;
    int unsigned priv;
    priv = (kind == KindFetch) ? ctx.priv : ctx.ld_st_priv;
    // Without translation most addresses are physical ones (VA[63:56] zero)
    if ((ctx.satp_mode != SatpSv39 || priv == PrivM) && $urandom_range(99) < 75)
      return gen.pick_va(kind) & 64'h00FF_FFFF_FFFF_FFFF;
    if (hot.size() > 0 && $urandom_range(99) < 72) begin
      va = hot[$urandom_range(hot.size()-1)];
      va = (va & ~64'hFFF) | 64'($urandom_range(4095));
    end else begin
      va = gen.pick_va(kind);
      hot.push_back(va);
      if (hot.size() > 24) void'(hot.pop_front());
    end
    return va;
  endfunction

  function automatic void drive_requests();
    itlb_req = '0;
    dtlb_req = '0;
    f_look_next.valid = 1'b0;
    p_look_next.valid = 1'b0;
    d_look.valid = 1'b0;
    dtlb_oldest = 1'b0;
    if (dir_on) begin
      if (dir_fetch || dir_both) begin
        itlb_req[0] = '{1'b1, dir_va, ACC_FETCH, 2'd2};
        f_look_next = '{1'b1, dir_va, KindFetch, 2, ctx, cyc, -1};
      end
      if (!dir_fetch || dir_both) begin
        dtlb_req = '{1'b1, dir_va, dir_store ? ACC_STORE : ACC_LOAD, 2'd3};
        d_look = '{1'b1, dir_va, dir_store ? KindStore : KindLoad, 3, ctx, cyc, -1};
        d_look.ctx.oldest = dir_store;
        dtlb_oldest = dir_store;
      end
      return;
    end
    // Fetch: a new request when the last one is answered, reissued in most cycles
    if (f_on && !f_busy) begin
      f_va = pick_va(KindFetch) & ~64'h3;
      f_busy = 1'b1;
      f_start = cyc;
      f_missed = 1'b0;
    end
    if (f_busy && $urandom_range(99) < 90) begin
      itlb_req[0] = '{1'b1, f_va, ACC_FETCH, 2'd2};
      f_look_next = '{1'b1, f_va, KindFetch, 2, ctx, cyc, -1};
    end
    // Probe: an address ahead of fetch
    if (p_on && $urandom_range(99) < 50) begin
      u64_t va;
      va = pick_va(KindFetch) & ~64'h3;
      itlb_req[1] = '{1'b1, va, ACC_FETCH, 2'd2};
      p_look_next = '{1'b1, va, KindFetch, 2, ctx, cyc, -1};
    end
    // Loads and stores: refill the pool, look one op up
    for (int unsigned s = 0; s < DPool; s++) begin
      if (d_on && !d_busy[s] && $urandom_range(99) < 40) begin
        int unsigned sz;
        d_busy[s] = 1'b1;
        d_kind[s] = ($urandom_range(99) < 55) ? KindLoad : KindStore;
        sz = $urandom_range(3);
        d_size[s] = sz;
        if (f_busy && $urandom_range(99) < 15)
          d_va[s] = (f_va & ~64'hFFF) | 64'($urandom_range(4095));
        else d_va[s] = pick_va(d_kind[s]);
        d_va[s] = d_va[s] & ~((64'd1 << sz) - 1);
        d_start[s] = cyc;
        d_missed[s] = 1'b0;
      end
    end
    if ($urandom_range(99) < 75) begin
      int s;
      s = $urandom_range(DPool - 1);
      if (d_busy[s]) begin
        bit old;
        // The oldest op in the ROB: a store replayed after a miss mostly is, a new one seldom
        old = $urandom_range(99) < ((d_kind[s] == KindStore && d_missed[s]) ? 60 : 20);
        dtlb_req = '{1'b1, d_va[s], d_kind[s] == KindLoad ? ACC_LOAD : ACC_STORE, d_size[s][1:0]};
        d_look = '{1'b1, d_va[s], d_kind[s], d_size[s], ctx, cyc, s};
        d_look.ctx.oldest = old;
        dtlb_oldest = old;
      end
    end
  endfunction

  function automatic void note_request(u64_t start, bit missed, u64_t now);
    n_requests++;
    if (!missed) n_req_first_hit++;
    else begin
      n_missed_reqs++;
      miss_latency += now - start;
    end
  endfunction

  // Two TLBs answered in the same cycle for the same page after both missed: one walk
  // answered both (an L2 TLB hit answers one TLB per cycle)
  function automatic void note_resolution(bit itlb, look_t l, bit missed);
    u64_t page;
    page = {l.ctx.asid[15:0], 16'h0, l.va[63:12]} ^ (64'(l.ctx.satp_mode) << 60);
    if (!missed) return;
    if (itlb) begin
      last_itlb_res_cycle = l.cycle;
      last_itlb_res_page  = page;
    end else begin
      last_dtlb_res_cycle = l.cycle;
      last_dtlb_res_page  = page;
    end
    if (last_itlb_res_cycle == last_dtlb_res_cycle && last_itlb_res_page == last_dtlb_res_page)
      u_cov.sample_event(EvMerge);
  endfunction

  function automatic void sample_requests();
    bit resolved;
    // ITLB results are those of the previous cycle's lookups
    if (f_look.valid) begin
      resolved = check(0, f_look, itlb_rsp[0]);
      if (dir_on && resolved) begin
        dir_got = 1'b1;
        dir_got_af = itlb_rsp[0].access_fault;
        dir_got_cycle = f_look.cycle;
        dir_got_port = 0;
      end
      if (!dir_on && f_busy && f_look.va == f_va) begin
        if (!resolved) f_missed = 1'b1;
        else begin
          note_request(f_start, f_missed, cyc);
          note_resolution(1'b1, f_look, f_missed);
          f_busy = 1'b0;
        end
      end
    end
    if (p_look.valid) void'(check(1, p_look, itlb_rsp[1]));
    f_look = f_look_next;
    p_look = p_look_next;
    if (d_look.valid) begin
      resolved = check(2, d_look, dtlb_rsp);
      if (dir_on && resolved) begin
        dir_got = 1'b1;
        dir_got_af = dtlb_rsp.access_fault;
        dir_got_cycle = d_look.cycle;
        dir_got_port = 2;
      end
      if (d_look.slot >= 0) begin
        if (!resolved) d_missed[d_look.slot] = 1'b1;
        else begin
          note_request(d_start[d_look.slot], d_missed[d_look.slot], cyc);
          note_resolution(1'b0, d_look, d_missed[d_look.slot]);
          d_busy[d_look.slot] = 1'b0;
        end
      end
    end
    // Watchdog: a request unanswered for too long
    if (f_busy && cyc - f_start > Watchdog) begin
      errors++;
      $display("%0d: ERROR fetch VA %016h unanswered for %0d cycles (%s)", cyc, f_va, Watchdog,
               ctx_text(ctx));
      f_busy = 1'b0;
    end
    for (int unsigned s = 0; s < DPool; s++) begin
      if (d_busy[s] && cyc - d_start[s] > Watchdog) begin
        errors++;
        $display("%0d: ERROR load/store VA %016h unanswered for %0d cycles (%s)", cyc, d_va[s],
                 Watchdog, ctx_text(ctx));
        d_busy[s] = 1'b0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Random control and the actions of a cycle
  // ---------------------------------------------------------------------------------------
  function automatic wk_sfence_t random_sfence(output fence_t f);
    wk_sfence_t s;
    int unsigned form;
    u64_t va;
    form = $urandom_range(3);
    va = (hot.size() > 0 && $urandom_range(99) < 80) ? hot[$urandom_range(hot.size()-1)] :
        gen.pick_va(KindLoad);
    s.all_va = form[0];
    s.all_asid = form[1];
    s.vpn = va[38:12];
    s.asid = ($urandom_range(99) < 70) ? ctx.asid[15:0] : gen.asid[$urandom_range(2)];
    if ($urandom_range(99) < 3) s.asid = 16'($urandom());
    f = '{0, s.all_va, s.all_asid, 64'(s.vpn), s.asid};
    return s;
  endfunction

  function automatic void random_control();
    fence_t f;
    bit glob;
    int unsigned lvl;
    if (!ctl_on) return;
    if ($urandom_range(149) == 0) begin
      u64_t slot;
      slot = gen.mutate(cyc, glob, lvl);
      if (cyc >= mem.trace_from && cyc <= mem.trace_to)
        $display(
            "%0d: PTE rewrite at level %0d%s: %014h = %016h",
            cyc,
            lvl,
            glob ? " (global)" : "",
            gen.last_pa,
            img.read(
                gen.last_pa
            )
        );
    end
    if (sf_pend == 0 && $urandom_range(119) == 0) begin
      act_sf_ops = 1'b1;
      act_sf_val = random_sfence(f);
    end else if (sf_pend == 1 && cyc < sf_commit_at && $urandom_range(29) == 0) begin
      act_sf_ops = 1'b1;  // a second fence before the first commits
      act_sf_val = random_sfence(f);
    end
    if (sf_pend == 0 && !act_sf_ops && $urandom_range(299) == 0) begin
      act_satp = 1'b1;
      act_satp_asid = $urandom_range(2);
      act_satp_mode = ($urandom_range(99) < 6) ? 0 : SatpSv39;
    end
    if ($urandom_range(99) == 0) begin
      random_csr();
      act_flush = 1'b1;
      act_flush_kind = ($urandom_range(1) == 0) ? FLUSH_TRAP : FLUSH_XRET;
    end
    if ($urandom_range(89) == 0) begin
      act_flush = 1'b1;
      case ($urandom_range(
          3
      ))
        0: act_flush_kind = FLUSH_TRAP;
        1: act_flush_kind = FLUSH_REPLAY;
        2: act_flush_kind = FLUSH_REFETCH;
        default: act_flush_kind = FLUSH_FENCE_I;
      endcase
    end
  endfunction

  function automatic void gen_drop_event();
    bit any;
    any = 1'b0;
    for (int unsigned w = 0; w < NWalk; w++) any |= mem.walk_active[w] || mem.out_valid[w];
    if (any) u_cov.sample_event(EvGenDrop);
    mem.drop_walks();
    dc.gen_advance(cyc);
    ref_m.inj_clear(cyc);
  endfunction

  function automatic void drive_actions();
    fence_t f;
    sf_valid = 1'b0;
    sf_ops = '0;
    sf_commit = 1'b0;
    flush = '0;
    if (flush_next) begin
      flush = '{1'b1, FLUSH_REFETCH, 64'h8000_0000};
      flush_next = 1'b0;
    end
    if (act_flush) begin
      flush = '{1'b1, act_flush_kind, 64'h8000_0000};
      act_flush = 1'b0;
    end
    if (act_sf_ops) begin
      sf_valid = 1'b1;
      sf_ops = act_sf_val;
      f = '{0, act_sf_val.all_va, act_sf_val.all_asid, 64'(act_sf_val.vpn), act_sf_val.asid};
      sf_q.push_back(f);
      if (sf_pend == 1) u_cov.sample_event(EvSecondFence);
      if (sf_pend == 0) begin
        sf_commit_at  = cyc + 1 + 64'($urandom_range(6));
        sf_flush_when = ($urandom_range(99) < 60) ? 0 : ($urandom_range(99) < 60) ? 1 : 2;
      end
      sf_pend++;
      act_sf_ops = 1'b0;
    end
    // The ROB's flush of an sfence.vma: with the pulse, the cycle before it, or after it
    if (sf_pend > 0 && !act_commit && !sf_manual && sf_flush_when == 1 && cyc + 1 == sf_commit_at)
      flush = '{1'b1, FLUSH_REFETCH, 64'h8000_0000};
    if (sf_pend > 0 && (act_commit || (!sf_manual && cyc >= sf_commit_at))) begin
      sf_commit = 1'b1;
      f = sf_q.pop_front();
      f.cycle = cyc;
      ref_m.fence(f);
      if (cyc >= mem.trace_from && cyc <= mem.trace_to)
        $display(
            "%0d: sfence.vma commit all_va %0d all_asid %0d vpn %07h asid %04h",
            cyc,
            f.all_va,
            f.all_asid,
            f.vpn,
            f.asid
        );
      gen_drop_event();
      case ({
        f.all_va, f.all_asid
      })
        2'b11:   u_cov.sample_event(EvSfAll);
        2'b10:   u_cov.sample_event(EvSfAsid);
        2'b01:   u_cov.sample_event(EvSfVa);
        default: u_cov.sample_event(EvSfVaAsid);
      endcase
      if (sf_flush_when == 0 || act_commit) flush = '{1'b1, FLUSH_REFETCH, 64'h8000_0000};
      else if (sf_flush_when == 2) flush_next = 1'b1;
      sf_pend--;
      if (sf_pend > 0) begin
        sf_commit_at  = cyc + 1 + 64'($urandom_range(4));
        sf_flush_when = 0;
      end
    end
    act_commit = 1'b0;
    // A satp write: the new value is seen from this cycle, with the refetch flush
    if (act_satp) begin
      set_satp(act_satp_asid, act_satp_mode);
      if (act_satp_root != 0) ctx.root_ppn = act_satp_root;
      act_satp_root = 0;
      flush = '{1'b1, FLUSH_REFETCH, 64'h8000_0000};
      gen_drop_event();
      u_cov.sample_event(EvSatp);
      act_satp = 1'b0;
    end
    // A flush other than a replay clears the TLBs' fault registers
    if (flush.valid && flush.kind != FLUSH_REPLAY) ref_m.inj_clear(cyc);
    set_ctx_csr();
  endfunction

  // ---------------------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------------------
  task automatic step();
    bit             ready    [tb_mmu_mem::MaxPorts];
    bit             rvalid   [tb_mmu_mem::MaxPorts];
    u64_t           rdata    [tb_mmu_mem::MaxPorts];
    bit             rerr     [tb_mmu_mem::MaxPorts];
    bit             dc_ready;
    bit             dc_valid [     tb_mmu_dc::MaxW];
    int unsigned    dc_out   [     tb_mmu_dc::MaxW];
    u64_t           dc_data  [     tb_mmu_dc::MaxW];
    bit             dc_wake;
    tb_mmu_dc::op_t op;
    @(posedge clk);
    #1;
    cyc++;
    mem.drive(cyc, ready, rvalid, rdata, rerr);
    dc.drive(cyc, dc_ready, dc_valid, dc_out, dc_data, dc_wake);
    dcw_ready = dc_ready;
    dcw_wake  = dc_wake;
    for (int unsigned w = 0; w < wk_dc_pkg::DCW_N; w++) begin
      dcw_rsp[w].valid   = dc_valid[w];
      dcw_rsp[w].outcome = wk_dc_pkg::wk_dcw_out_e'(dc_out[w]);
      dcw_rsp[w].data    = dc_data[w];
    end
    for (int unsigned w = 0; w < NWalk; w++) begin
      if (!dc.ev_rsp[w]) continue;
      u_cov.sample_dc(ctx.adue, w, dc.ev_op[w].kind, dc.ev_out[w]);
      if (dc.ev_op[w].kind == DcOpRd && dc.ev_out[w] == tb_mmu_dc::ODATA)
        mem.dc_read(w, cyc, dc.ev_op[w].paddr, dc.ev_data[w], 1'b0);
      if (dc.ev_op[w].kind == DcOpRd && dc.ev_out[w] == tb_mmu_dc::OFAULT)
        mem.dc_read(w, cyc, dc.ev_op[w].paddr, 64'd0, 1'b1);
    end
    for (int unsigned w = 0; w < NWalk; w++) begin
      walk_ready[w] = ready[w];
      walk_rsp_valid[w] = rvalid[w];
      walk_rsp[w].rdata = rdata[w];
      walk_rsp[w].err = rerr[w];
    end
    random_control();
    drive_actions();
    drive_requests();
    @(negedge clk);
    for (int unsigned w = 0; w < NWalk; w++) mem.sample(cyc, w, walk_valid[w], 64'(walk_paddr[w]));
    op.kind  = (dcw_req.kind == wk_dc_pkg::DCW_AD) ? DcOpAd : DcOpRd;
    op.id    = 32'(dcw_req.id);
    op.paddr = 64'(dcw_req.paddr);
    op.syn   = dcw_req.syn;
    op.pte   = dcw_req.pte;
    op.set_d = dcw_req.set_d;
    if (dc.sample(cyc, dcw_valid, op) && op.kind == DcOpAd)
      void'(adchk.check_update(op.paddr, op.pte, op.set_d, adue, cyc));
    sample_requests();
    for (int unsigned w = 0; w < NWalk; w++) begin
      if (mem.ev_walk_end[w]) u_cov.sample_walk(mem.done_reads[w], mem.done_wc[w]);
      if (mem.ev_wc_hit[w]) u_cov.sample_event(EvWcHit);
    end
    if (mem.ooo_rsps != last_ooo) u_cov.sample_event(EvOutOfOrder);
    if (mem.err_rsps != last_err) u_cov.sample_event(EvBusErr);
    if (NWalk > 1 && mem.walk_active[0] && mem.walk_active[NWalk-1] && !last_both)
      u_cov.sample_event(EvBothBusy);
    last_both = NWalk > 1 && mem.walk_active[0] && mem.walk_active[NWalk-1];
    last_ooo  = mem.ooo_rsps;
    last_err  = mem.err_rsps;
    // The walkers' clock enable must be high while a PTE read is outstanding
    if (!busy && !mem.idle()) begin
      errors++;
      if (errors <= 20) $display("%0d: ERROR mmu_pmu_busy_o low with a PTE read outstanding", cyc);
    end
    if (!busy && !dc.idle()) begin
      errors++;
      if (errors <= 20) $display("%0d: ERROR mmu_pmu_busy_o low with a D-cache op in flight", cyc);
    end
  endtask

  // Stop the agents; wait for every walk to end and the clock enable to fall
  task automatic drain();
    int unsigned quiet;
    int unsigned n;
    f_on   = 1'b0;
    p_on   = 1'b0;
    d_on   = 1'b0;
    ctl_on = 1'b0;
    f_busy = 1'b0;
    for (int unsigned s = 0; s < DPool; s++) d_busy[s] = 1'b0;
    quiet = 0;
    n = 0;
    while (quiet < 4) begin
      step();
      n++;
      if (mem.idle() && dc.idle() && !busy && sf_pend == 0) quiet++;
      else quiet = 0;
      if (n == 3000) begin
        errors++;
        $display(
            "%0d: ERROR walkers' clock enable high or a read outstanding 3000 cycles after the",
            cyc, " requests stopped");
        break;
      end
    end
  endtask

  // sfence.vma x0, x0 (operands, then the commit with its flush)
  task automatic full_fence();
    act_sf_ops = 1'b1;
    act_sf_val = '0;
    act_sf_val.all_va = 1'b1;
    act_sf_val.all_asid = 1'b1;
    step();
    act_commit = 1'b1;
    step();
    repeat (3) step();
  endtask

  // ---------------------------------------------------------------------------------------
  // Random phases
  // ---------------------------------------------------------------------------------------
  task automatic random_phase(int unsigned n_req, bit ad, bit noread);
    int unsigned target;
    pmp_model_cfg_t c;
    drain();
    adchk.check_image(cyc);
    ctx.adue = ad;
    dc.forget_lines();
    dc.randomize_phase();
    // With ADUE clear, the first PTE read of each walker finds a failed fill of another
    // requester (DCW_FAULT), so every read outcome is reached on every walker in such a phase
    for (int unsigned w = 0; w < tb_mmu_dc::MaxW; w++) dc.force_rd_fault[w] = !ad && (w < NWalk);
    gen.gen_pmp(c, noread);
    ref_m.pmp = c;
    drive_pmp();
    img.clear_err();
    for (int unsigned e = 0; e < $urandom_range(2); e++)
      img.add_err((gen.next_table - 1 - 64'($urandom_range(3 * gen.NAsid + 10))) << 12, 4096);
    if ($urandom_range(1) == 0) img.add_err(64'h9000_0000 + (64'($urandom_range(31)) << 12), 4096);
    mem.ready_pct = 40 + $urandom_range(60);
    mem.lat_min   = 1 + $urandom_range(2);
    mem.lat_max   = mem.lat_min + $urandom_range(12);
    mem.lat_long  = mem.lat_max + $urandom_range(40);
    random_csr();
    set_satp($urandom_range(2), SatpSv39);
    set_ctx_csr();
    full_fence();
    $display("%0d: random phase: PMP%s, ready %0d%%, latency %0d to %0d (%0d)", cyc,
             tb_mmu_pmp_text(c), mem.ready_pct, mem.lat_min, mem.lat_max, mem.lat_long);
    $display("      menvcfg.ADUE %0d; D-cache %s: ready %0d%%, retry %0d%%, lines held %0d%% %s",
             ctx.adue, dc.mem_only ? "memory only" : "as drawn", dc.ready_pct, dc.retry_pct,
             dc.p_held,
             $sformatf("(other set %0d%%), fill %0d%%, write-back %0d%%, update fill errors %0d%%",
                       dc.p_alias, dc.p_fill, dc.p_wbb, dc.fail_pct));
    foreach (img.err_base[e]) $display("      bus errors at %014h", img.err_base[e]);
    f_on   = 1'b1;
    p_on   = 1'b1;
    d_on   = 1'b1;
    ctl_on = 1'b1;
    target = n_requests + n_req;
    while (n_requests < target) step();
  endtask

  // ---------------------------------------------------------------------------------------
  // Directed: a satp write or an sfence.vma at every cycle of a walk
  // ---------------------------------------------------------------------------------------
  localparam u64_t DirVa = (64'h0AA << 30) | (64'h055 << 21) | (64'h033 << 12) | 64'h120;
  localparam u64_t DirPa1 = 64'h8123_4000;  // ASID 0 before the rewrite
  localparam u64_t DirPa2 = 64'h8567_8000;  // ASID 0 after the rewrite
  localparam u64_t DirPa3 = 64'h89AB_C000;  // ASID 1
  u64_t dir_leaf_pa[2];

  // V R W X, S page, not global; A and D set, or both clear (the walk's update sets them)
  function automatic u64_t dir_leaf(u64_t pa, bit ad_clear = 1'b0);
    return ((pa >> 12) << 10) | (ad_clear ? 64'h0F : 64'hCF);
  endfunction

  // The D-cache of a directed trial: mode 0 memory path (every read DCW_MEM), 1 D-cache path
  // (every line held: DCW_DATA), 2 A/D update (D-cache path, ADUE set, leaves with A and D
  // clear, DTLB lookups as stores of the oldest op); every result two cycles after the grant
  function automatic void directed_mode(int unsigned mode);
    dc.forget_lines();
    dc.set_directed(2, mode == 0);
    ctx.adue  = (mode == 2);
    dir_store = (mode == 2);
  endfunction

  function automatic void setup_directed_tables();
    u64_t t1;
    u64_t t0;
    for (int unsigned a = 0; a < 2; a++) begin
      t1 = gen.new_table();
      t0 = gen.new_table();
      mem.table_level[t1] = 1;
      mem.table_level[t0] = 0;
      img.write(gen.root[a] * PageBytes + 64'h0AA * PteBytes, (t1 << 10) | 64'h1, cyc);
      img.write(t1 * PageBytes + 64'h055 * PteBytes, (t0 << 10) | 64'h1, cyc);
      dir_leaf_pa[a] = t0 * PageBytes + 64'h033 * PteBytes;
      img.write(dir_leaf_pa[a], dir_leaf(a == 0 ? DirPa1 : DirPa3), cyc);
    end
  endfunction

  // One trial: variant 0 satp write (ASID 0 to ASID 1), 1..4 sfence.vma (x0,x0), (x0,asid),
  // (va,x0), (va,asid) after the leaf of ASID 0 is rewritten; at relative cycle k (none when
  // k < 0); D-cache mode as directed_mode. Returns the relative cycle of the first lookup
  // answered without a miss.
  task automatic directed_trial(bit fetch, int unsigned mode, int unsigned variant, int k,
                                output int answered);
    int rel;
    int after;
    u64_t t0;
    pmp_model_cfg_t c;
    drain();
    mem.ready_pct = 100;
    mem.lat_min   = 3;
    mem.lat_max   = 3;
    mem.lat_long  = 3;
    for (int unsigned i = 0; i < ModelEntries; i++) begin
      c.cfg[i]  = 8'h00;
      c.addr[i] = 0;
    end
    c.cfg[7]  = 8'h1F;
    c.addr[7] = (64'd1 << ModelWordW) - 1;
    ref_m.pmp = c;
    drive_pmp();
    img.clear_err();
    img.write(dir_leaf_pa[0], dir_leaf(DirPa1, mode == 2), cyc + 1);
    img.write(dir_leaf_pa[1], dir_leaf(DirPa3, mode == 2), cyc + 1);
    directed_mode(mode);
    ctx.priv = PrivS;
    mprv = 1'b0;
    ctx.sum = 1'b0;
    ctx.mxr = 1'b0;
    update_ld_st_priv();
    set_satp(0, SatpSv39);
    set_ctx_csr();
    full_fence();
    dir_fetch = fetch;
    dir_both = 1'b0;
    sf_manual = 1'b1;
    dir_text = $sformatf(
        " (directed mode %0d variant %0d at relative cycle %0d, first lookup at cycle %0d)",
        mode,
        variant,
        k,
        cyc + 3
    );
    dir_va = DirVa;
    answered = -1;
    after = -1;
    t0 = cyc + 3;  // the cycle of relative cycle 0 (the loop starts at -2)
    for (rel = -2; rel < 400; rel++) begin
      dir_on  = (rel >= 0);
      dir_got = 1'b0;
      if (variant > 0 && rel == k - 2 || (k < 2 && rel == -1 && variant > 0 && k >= 0)) begin
        act_sf_ops = 1'b1;
        act_sf_val = '0;
        act_sf_val.all_va = (variant == 1 || variant == 2);
        act_sf_val.all_asid = (variant == 1 || variant == 3);
        act_sf_val.vpn = DirVa[38:12];
        act_sf_val.asid = gen.asid[0][15:0];
      end
      if (rel == k && variant > 0) begin
        img.write(dir_leaf_pa[0], dir_leaf(DirPa2, mode == 2), cyc + 1);
        act_commit = 1'b1;
      end
      if (rel == k && variant == 0) begin
        act_satp = 1'b1;
        act_satp_asid = 1;
        act_satp_mode = SatpSv39;
      end
      step();
      if (dir_got && answered < 0) answered = int'(dir_got_cycle - t0);
      // After the event: the first answer must come, and be the new state's (the model's
      // window allows only that one)
      if (dir_got && (k < 0 || int'(dir_got_cycle - t0) > k)) begin
        if (after < 0) after = int'(dir_got_cycle - t0);
        if (int'(dir_got_cycle - t0) > after + 6) break;
        dir_both = 1'b1;
      end
      if (k < 0 && answered >= 0) break;
    end
    dir_on = 1'b0;
    dir_both = 1'b0;
    sf_manual = 1'b0;
    step();
    if (k >= 0 && after < 0) begin
      errors++;
      $display("%0d: ERROR directed %s mode %0d variant %0d at cycle %0d: no answer within %s",
               cyc, fetch ? "ITLB" : "DTLB", mode, variant, k, "400 cycles");
    end
    // Self-check of the model: after the event only the new translation is allowed
    if (k >= 0) begin
      res_t allowed [$];
      bit   miss_ok;
      ref_m.expect_lookup(DirVa, KindLoad, 3, ctx, cyc, allowed, miss_ok);
      if (allowed.size() != 1 || allowed[0].kind != ResOk ||
          allowed[0].paddr != ((variant == 0 ? DirPa3 : DirPa2) | (DirVa & 64'hFFF))) begin
        errors++;
        $display("%0d: ERROR directed mode %0d variant %0d: model allows %0d results after %s",
                 cyc, mode, variant, allowed.size(), "the event");
        foreach (allowed[i]) $display("      allowed: %s", res_text(allowed[i]));
        dump_walk(DirVa, ctx);
      end
    end
  endtask

  task automatic directed();
    int n;
    int got;
    int unsigned trials;
    string names[5];
    string modes[3];
    modes = '{"memory path", "D-cache path", "A/D update"};
    names = '{
        "satp write",
        "sfence.vma x0,x0",
        "sfence.vma x0,asid",
        "sfence.vma va,x0",
        "sfence.vma va,asid"
    };
    trials = 0;
    setup_directed_tables();
    for (int unsigned m = 0; m < 3; m++) begin
      for (int f = 0; f < 2; f++) begin
        directed_trial(f[0], m, 1, -1, n);
        $display("DIRECTED %s %s: undisturbed walk answered at cycle %0d after the first lookup",
                 f ? "ITLB" : "DTLB", modes[m], n);
        if (n < 0) begin
          errors++;
          $display("ERROR directed baseline unanswered");
          n = 0;
        end
        for (int unsigned v = 0; v < 5; v++) begin
          for (int k = 0; k <= n + 1; k++) begin
            directed_trial(f[0], m, v, k, got);
            trials++;
          end
          $display("DIRECTED %s %s, %s at cycles 0 to %0d of the walk: checked",
                   f ? "ITLB" : "DTLB", modes[m], names[v], n + 1);
        end
      end
    end
    // ADUE falls only with no walk in flight (a walk that read its leaf under ADUE updates it)
    drain();
    ctx.adue  = 1'b0;
    dir_store = 1'b0;
    set_ctx_csr();
    $display("DIRECTED %0d trials", trials);
  endtask

  // ---------------------------------------------------------------------------------------
  // Directed: a walk whose level-2 PTE read the memory holds across N generation advances
  // (doc/mmu.rst, generation rule: a walk in flight at an advance writes nothing, whatever
  // the number of advances). Page HoldVa of ASID 0 maps to HoldPaOld through the level-1 and
  // level-0 tables t1a, t0a; the new state maps it to HoldPaNew through t1b, t0b. A lookup of
  // HoldVa misses and walks; its level-2 read is held by the memory; meanwhile either a satp
  // write to a second root of the same ASID and N - 1 sfence.vma with rs1 = x0 (by_satp), or
  // a rewrite of the level-2 PTE and N sfence.vma with rs1 = x0, advance the generation. The
  // lookups go on until the held read has been answered, every walk has ended and 60 more
  // cycles have passed: every answer must be the model's (only HoldPaNew), at least one must
  // come after the held read's answer, and the held read must have been answered after the
  // last advance (the walk was in flight across all of them).
  // ---------------------------------------------------------------------------------------
  localparam u64_t HoldVa = (64'h0CC << 30) | (64'h066 << 21) | (64'h044 << 12) | 64'h230;
  localparam u64_t HoldPaOld = 64'h8246_8000;
  localparam u64_t HoldPaNew = 64'h8ACE_0000;
  localparam int unsigned HoldSlot = 32'h0CC;  // a root slot the random tables leave unused
  u64_t hold_root_new;  // second root of ASID 0: HoldVa through t1b
  u64_t hold_ptr_old;  // root slot HoldSlot: pointer to t1a ...
  u64_t hold_ptr_new;  // ... or to t1b

  function automatic void setup_hold_tables();
    u64_t t1a;
    u64_t t0a;
    u64_t t1b;
    u64_t t0b;
    hold_root_new = gen.new_table();
    t1a = gen.new_table();
    t0a = gen.new_table();
    t1b = gen.new_table();
    t0b = gen.new_table();
    mem.table_level[hold_root_new] = 2;
    mem.table_level[t1a] = 1;
    mem.table_level[t0a] = 0;
    mem.table_level[t1b] = 1;
    mem.table_level[t0b] = 0;
    hold_ptr_old = (t1a << 10) | 64'h1;
    hold_ptr_new = (t1b << 10) | 64'h1;
    img.write(t1a * PageBytes + 64'h066 * PteBytes, (t0a << 10) | 64'h1, cyc);
    img.write(t0a * PageBytes + 64'h044 * PteBytes, dir_leaf(HoldPaOld), cyc);
    img.write(t1b * PageBytes + 64'h066 * PteBytes, (t0b << 10) | 64'h1, cyc);
    img.write(t0b * PageBytes + 64'h044 * PteBytes, dir_leaf(HoldPaNew), cyc);
    img.write(hold_root_new * PageBytes + 64'(HoldSlot) * PteBytes, hold_ptr_new, cyc);
  endfunction

  // One sfence.vma with rs1 = x0: rs2 = x0, or rs2 = the ASID (asid_form)
  task automatic hold_fence(bit asid_form);
    act_sf_ops = 1'b1;
    act_sf_val = '0;
    act_sf_val.all_va = 1'b1;
    act_sf_val.all_asid = !asid_form;
    act_sf_val.asid = gen.asid[0][15:0];
    step();
    act_commit = 1'b1;
    step();
  endtask

  task automatic hold_trial(bit fetch, bit by_satp, int unsigned n_adv);
    pmp_model_cfg_t c;
    u64_t root_pa;
    u64_t last_adv;
    u64_t quiet_from;
    bit got_after;
    int unsigned err_before;
    int unsigned n;
    string what;
    string how;
    drain();
    mem.ready_pct = 100;
    mem.lat_min   = 3;
    mem.lat_max   = 3;
    mem.lat_long  = 3;
    for (int unsigned i = 0; i < ModelEntries; i++) begin
      c.cfg[i]  = 8'h00;
      c.addr[i] = 0;
    end
    c.cfg[7]  = 8'h1F;
    c.addr[7] = (64'd1 << ModelWordW) - 1;
    ref_m.pmp = c;
    drive_pmp();
    img.clear_err();
    directed_mode(0);
    root_pa = gen.root[0] * PageBytes + 64'(HoldSlot) * PteBytes;
    img.write(root_pa, hold_ptr_old, cyc + 1);
    ctx.priv = PrivS;
    mprv = 1'b0;
    ctx.sum = 1'b0;
    ctx.mxr = 1'b0;
    update_ld_st_priv();
    set_satp(0, SatpSv39);
    set_ctx_csr();
    full_fence();
    // String variables: a conditional of two literals pads the shorter one
    if (by_satp) how = "satp write to a second root of the ASID, then sfence.vma x0,asid";
    else how = "level-2 PTE rewrite, then sfence.vma x0,x0";
    what = $sformatf("%s, %0d generation advances (%s)", fetch ? "ITLB" : "DTLB", n_adv, how);
    dir_text = $sformatf(" (directed held walk, %s)", what);
    err_before = errors;
    mem.hold_pa = root_pa;
    mem.hold_cycles = 200 + 64'(8 * n_adv);
    mem.hold_armed = 1'b1;
    mem.hold_taken = 1'b0;
    dir_fetch = fetch;
    dir_both = 1'b0;
    dir_va = HoldVa;
    dir_on = 1'b1;
    sf_manual = 1'b1;
    // The first lookup misses; its walk's level-2 read is accepted and held
    for (n = 0; n < 100 && !mem.hold_taken; n++) step();
    if (!mem.hold_taken) begin
      errors++;
      $display("%0d: ERROR directed held walk, %s: the level-2 read was not made", cyc, what);
    end
    // The advances, one to three cycles apart
    for (int unsigned a = 0; a < n_adv; a++) begin
      if (a == 0 && by_satp) begin
        act_satp = 1'b1;
        act_satp_asid = 0;
        act_satp_mode = SatpSv39;
        act_satp_root = hold_root_new;
        step();
      end else begin
        if (a == 0) img.write(root_pa, hold_ptr_new, cyc + 1);
        hold_fence(by_satp && a[0]);
      end
      repeat ($urandom_range(2)) step();
    end
    last_adv   = cyc;
    // Lookups until the held read is answered, no walk is in flight and 60 cycles have passed
    got_after  = 1'b0;
    quiet_from = 0;
    for (n = 0; n < 2000; n++) begin
      dir_got = 1'b0;
      step();
      if (dir_got && mem.hold_answered && dir_got_cycle > mem.hold_ans) got_after = 1'b1;
      if (!(mem.hold_answered && mem.idle() && dc.idle() && !busy)) quiet_from = cyc;
      else if (cyc - quiet_from >= 60 && got_after) break;
    end
    dir_on = 1'b0;
    sf_manual = 1'b0;
    step();
    if (!mem.hold_answered || mem.hold_ans <= last_adv) begin
      errors++;
      $display("%0d: ERROR directed held walk, %s: the held read %s", cyc, what,
               mem.hold_answered ? "was answered before the last advance" : "was never answered");
    end
    if (!got_after) begin
      errors++;
      $display("%0d: ERROR directed held walk, %s: no answer after the held read's answer", cyc,
               what);
    end
    // Self-check of the model: only the new translation is allowed
    begin
      res_t allowed [$];
      bit   miss_ok;
      ref_m.expect_lookup(HoldVa, KindLoad, 3, ctx, cyc, allowed, miss_ok);
      if (allowed.size() != 1 || allowed[0].kind != ResOk ||
          allowed[0].paddr != (HoldPaNew | (HoldVa & 64'hFFF))) begin
        errors++;
        $display("%0d: ERROR directed held walk, %s: the model allows %0d results", cyc, what,
                 allowed.size());
        foreach (allowed[i]) $display("      allowed: %s", res_text(allowed[i]));
      end
    end
    if (errors != err_before)
      $display("%0d: ERROR directed held walk, %s: %0d errors", cyc, what, errors - err_before);
  endtask

  task automatic directed_hold();
    int unsigned counts[9];
    string forms[2];
    counts = '{1, 2, 7, 8, 9, 15, 16, 17, 24};
    forms  = '{"fences", "satp write and fences"};
    setup_hold_tables();
    for (int f = 0; f < 2; f++) begin
      for (int s = 0; s < 2; s++) begin
        foreach (counts[i]) hold_trial(f[0], s[0], counts[i]);
        $display("DIRECTED %s walk held across 1 to 24 generation advances (%s): checked",
                 f ? "ITLB" : "DTLB", forms[s]);
      end
    end
    drain();
    set_satp(0, SatpSv39);
    set_ctx_csr();
  endtask

  // ---------------------------------------------------------------------------------------
  // Directed: a superpage filled over a smaller page that the TLB still holds. A 4 KiB page of
  // ASID 0 is looked up; then its root PTE is rewritten into a 1 GiB leaf without a fence (the
  // specification then allows either translation) and another page of that 1 GiB range,
  // outside the first one's 2 MiB range, is looked up, which walks and fills the 1 GiB leaf;
  // then the first page is looked up again: the TLB holds two entries that match it, and the
  // answer must still be one of the two translations.
  // ---------------------------------------------------------------------------------------
  localparam u64_t OvlVaSmall = (64'h0BB << 30) | (64'h000 << 21) | (64'h005 << 12) | 64'h040;
  localparam u64_t OvlVaOther = (64'h0BB << 30) | (64'h010 << 21) | (64'h007 << 12) | 64'h080;

  task automatic directed_overlap(bit fetch);
    u64_t t1;
    u64_t t0;
    u64_t root_pa;
    pmp_model_cfg_t c;
    drain();
    mem.ready_pct = 100;
    mem.lat_min   = 3;
    mem.lat_max   = 3;
    mem.lat_long  = 3;
    for (int unsigned i = 0; i < ModelEntries; i++) begin
      c.cfg[i]  = 8'h00;
      c.addr[i] = 0;
    end
    c.cfg[7]  = 8'h1F;
    c.addr[7] = (64'd1 << ModelWordW) - 1;
    ref_m.pmp = c;
    drive_pmp();
    img.clear_err();
    t1 = gen.new_table();
    t0 = gen.new_table();
    mem.table_level[t1] = 1;
    mem.table_level[t0] = 0;
    root_pa = gen.root[0] * PageBytes + 64'h0BB * PteBytes;
    img.write(root_pa, (t1 << 10) | 64'h1, cyc + 1);
    img.write(t1 * PageBytes, (t0 << 10) | 64'h1, cyc + 1);
    img.write(t0 * PageBytes + 5 * PteBytes, dir_leaf(64'h8AAA_A000), cyc + 1);
    ctx.priv = PrivS;
    mprv = 1'b0;
    ctx.sum = 1'b0;
    ctx.mxr = 1'b0;
    update_ld_st_priv();
    set_satp(0, SatpSv39);
    set_ctx_csr();
    full_fence();
    dir_text = $sformatf(" (directed overlap, %s)", fetch ? "ITLB" : "DTLB");
    dir_fetch = fetch;
    dir_both = 1'b0;
    dir_va = OvlVaSmall;
    dir_on = 1'b1;
    for (int n = 0; n < 200; n++) begin
      dir_got = 1'b0;
      step();
      if (dir_got) break;
    end
    dir_on = 1'b0;
    step();
    step();
    // The root PTE becomes a 1 GiB leaf (PA 0x8000_0000), no sfence.vma
    img.write(root_pa, ((64'h8000_0000 >> 12) << 10) | 64'hCF, cyc + 1);
    dir_va = OvlVaOther;
    dir_on = 1'b1;
    for (int n = 0; n < 200; n++) begin
      dir_got = 1'b0;
      step();
      if (dir_got) break;
    end
    dir_va = OvlVaSmall;
    for (int n = 0; n < 8; n++) step();
    dir_on = 1'b0;
    step();
    $display("DIRECTED %s overlap of a 1 GiB fill over a held 4 KiB entry: checked",
             fetch ? "ITLB" : "DTLB");
  endtask

  // ---------------------------------------------------------------------------------------
  // Directed: the A/D update whose fill fails. ADUE set, the leaf's A and D clear, its line not
  // in the cache: the leaf is read from memory, the update allocates an MSHR (DCW_WAIT) whose
  // fill ends with a bus error, and the update offered again after the wake-up is answered
  // DCW_FAULT. The walk must end in an access fault of the original access (doc/dcache.rst,
  // Walker port; doc/mmu.rst, Walks): the first answer must be an access fault, and the
  // update must not be offered again (tb_mmu_dc).
  // ---------------------------------------------------------------------------------------
  task automatic directed_ad_fault(bit fetch);
    pmp_model_cfg_t c;
    bit got;
    drain();
    mem.ready_pct = 100;
    mem.lat_min   = 3;
    mem.lat_max   = 3;
    mem.lat_long  = 3;
    for (int unsigned i = 0; i < ModelEntries; i++) begin
      c.cfg[i]  = 8'h00;
      c.addr[i] = 0;
    end
    c.cfg[7]  = 8'h1F;
    c.addr[7] = (64'd1 << ModelWordW) - 1;
    ref_m.pmp = c;
    drive_pmp();
    img.clear_err();
    img.write(dir_leaf_pa[0], dir_leaf(DirPa1, 1'b1), cyc + 1);
    directed_mode(2);
    dc.set_line(dir_leaf_pa[0], tb_mmu_dc::LAbsent, 1'b0);
    dc.force_fail = 1;
    ctx.priv = PrivS;
    mprv = 1'b0;
    ctx.sum = 1'b0;
    ctx.mxr = 1'b0;
    update_ld_st_priv();
    set_satp(0, SatpSv39);
    set_ctx_csr();
    full_fence();
    dir_text = $sformatf(" (directed A/D update fault, %s)", fetch ? "ITLB" : "DTLB");
    dir_fetch = fetch;
    dir_both = 1'b0;
    dir_va = DirVa;
    dir_on = 1'b1;
    got = 1'b0;
    for (int n = 0; n < 400; n++) begin
      dir_got = 1'b0;
      step();
      if (dir_got) begin
        got = 1'b1;
        break;
      end
    end
    dir_on = 1'b0;
    step();
    drain();
    if (!got || !dir_got_af || dc.force_fail != 0) begin
      string why;
      if (!got) why = "no answer within 400 cycles";
      else if (dc.force_fail != 0) why = "the update's failing fill was never allocated";
      else why = "the first answer after DCW_FAULT of the update is not an access fault";
      errors++;
      $display("%0d: ERROR directed %s: %s", cyc, dir_text, why);
    end
    ctx.adue  = 1'b0;
    dir_store = 1'b0;
    set_ctx_csr();
    $display("DIRECTED %s A/D update answered DCW_FAULT after DCW_WAIT: checked",
             fetch ? "ITLB" : "DTLB");
  endtask

  // ---------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------
  initial begin
    int unsigned n_req;
    int unsigned phases;
    int unsigned holes;
    int unsigned dc_err_before;
    real cpl;
    real own;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 0;
    if (!$value$plusargs("requests=%d", n_req)) n_req = 40000;
    if (!$value$plusargs("phases=%d", phases)) phases = 8;
    img   = new();
    ref_m = new(img);
    gen   = new(img);
    mem   = new(img, NWalk);
    dc    = new(img, ref_m, gen, NWalk, HasSyn);
    adchk = new(ref_m, img);
    if (!$value$plusargs("trace_from=%d", mem.trace_from)) mem.trace_from = 1;
    if (!$value$plusargs("trace_to=%d", mem.trace_to)) mem.trace_to = 0;
    dc.trace_from = mem.trace_from;
    dc.trace_to = mem.trace_to;
    cyc = 0;
    errors = 0;
    checks = 0;
    f_on = 0;
    p_on = 0;
    d_on = 0;
    ctl_on = 0;
    dir_on = 0;
    dir_store = 0;
    ctx.adue = 0;
    ctx.oldest = 0;
    f_look.valid = 0;
    p_look.valid = 0;
    sf_pend = 0;
    act_sf_ops = 0;
    act_commit = 0;
    act_flush = 0;
    act_satp = 0;
    act_satp_root = 0;
    flush_next = 0;
    sf_manual = 0;
    last_itlb_res_cycle = 1;
    last_dtlb_res_cycle = 0;
    gen.build(0);
    foreach (gen.tables1[i]) mem.table_level[gen.tables1[i]] = 1;
    foreach (gen.tables0[i]) mem.table_level[gen.tables0[i]] = 0;
    foreach (gen.root[a]) begin
      mem.table_level[gen.root[a]] = 2;
      ref_m.roots.push_back(gen.root[a]);
      ref_m.root_asid.push_back(gen.asid[a]);
    end
    random_csr();
    set_satp(0, SatpSv39);
    set_ctx_csr();
    for (int unsigned i = 0; i < Regions; i++) begin
      pmp_cfg[i]  = '0;
      pmp_addr[i] = '0;
    end
    itlb_req = '0;
    dtlb_req = '0;
    flush = '0;
    sf_valid = 1'b0;
    sf_ops = '0;
    sf_commit = 1'b0;
    walk_ready = '0;
    walk_rsp_valid = '0;
    walk_rsp = '0;
    dcw_ready = 1'b0;
    dcw_rsp = '0;
    dcw_wake = 1'b0;
    dtlb_oldest = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    // menvcfg.ADUE per phase: the first two phases 0 and 1, then at random; phases 2 and 5 have
    // a table page that S may not read
    for (int unsigned p = 0; p < phases; p++)
    random_phase(n_req / phases, p == 0 ? 1'b0 : p == 1 ? 1'b1 : 1'($urandom_range(1)), p % 3 == 2);
    drain();
    adchk.check_image(cyc);
    $display("RANDOM %0d requests in %0d phases, %0d cycles", n_requests, phases, cyc);
    directed();
    directed_hold();
    drain();
    // Figures
    cpl = mem.walk_levels ? real'(mem.walk_cycles) / real'(mem.walk_levels) : 0.0;
    own = mem.walk_levels ? real'(mem.walk_cycles - mem.mem_wait_cycles) / real'(mem.walk_levels) :
        0.0;
    $display(
        "FIGURE walks %0d, PTE reads %0d, %0.2f cycles per level (%0.2f of them in the walker,",
        mem.walks_done, mem.walk_levels, cpl, own, " the rest memory latency and backpressure)");
    $display("FIGURE walk-cache hits %0d of %0d walks; PTE reads with a bus error %0d",
             mem.wc_hit_walks, mem.walks_done, mem.err_rsps);
    $display("FIGURE requests %0d, answered at the first lookup (TLB hit) %0.1f%%", n_requests,
             100.0 * real'(n_req_first_hit) / real'(n_requests ? n_requests : 1));
    $display("FIGURE miss to answer %0.1f cycles on average over %0d missed requests",
             real'(miss_latency) / real'(n_missed_reqs ? n_missed_reqs : 1), n_missed_reqs);
    for (int unsigned p = 0; p < 3; p++)
    $display(
        "FIGURE %s lookups %0d, not a miss %0.1f%%",
        port_name(
            p
        ),
        n_lookups[p],
        100.0 * real'(n_lookup_hits[p]) / real'(n_lookups[p] ? n_lookups[p] : 1)
    );
    $display("FIGURE memory: %0d reads, %0d out-of-order answers, %0d cycles both walkers busy,",
             mem.reads, mem.ooo_rsps, mem.both_busy_cycles, " %0d stall cycles", mem.stall_cycles);
    directed_ad_fault(1'b0);
    directed_ad_fault(1'b1);
    drain();
    adchk.check_image(cyc);
    holes = u_cov.report(NWalk > 1, HasSyn);
    errors += mem.protocol_errors + dc.protocol_errors + adchk.errors;
    dc_err_before = dc.protocol_errors + adchk.errors;
    $display("COUNT D-cache ops %0d (PTE reads answered from the cache %0d, wake-ups %0d), %s",
             dc.ops, mem.dc_reads, dc.wakes,
             $sformatf(
                 "A/D updates checked %0d (%0d with D), updated PTEs checked in the image %0d",
                 adchk.updates, adchk.d_updates, adchk.image_checked));
    $display("%0d checks, %0d errors, %0d coverage holes before the overlap trials", checks,
             errors, holes);
    directed_overlap(1'b0);
    directed_overlap(1'b1);
    drain();
    errors += dc.protocol_errors + adchk.errors - dc_err_before;
    $display("%0d checks, %0d errors, %0d coverage holes", checks, errors, holes);
    if (errors != 0 || holes != 0 || n_requests == 0)
      $fatal(1, "tb_mmu: FAIL, %0d errors, %0d coverage holes", errors, holes);
    $display("tb_mmu: PASS");
    $finish;
  end

  // Cycle limit of the whole run
  initial begin
    #(64'd200_000_000);
    $fatal(1, "tb_mmu: FAIL, time limit");
  end

endmodule
