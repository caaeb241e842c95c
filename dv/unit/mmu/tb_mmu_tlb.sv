// tb_mmu_tlb: unit test of the lookup result of wk_tlb in its DTLB form (one combinational
// port) and its ITLB form (two registered ports; port 1 looks the address up as a fetch) against
// a model of the Sv39 rules of the privileged specification and doc/mmu.rst. Each
// trial flushes the TLB (sfence.vma x0, x0 and a generation advance), misses on a random page,
// answers the walk request with a random legal leaf (4 KiB, 2 MiB or 1 GiB; R/W/X with W only
// with R, U, G, A, D, ASID) or, one trial in four, a page or access fault, and a random PMP
// configuration, then runs +lookups=N lookups in and around the page with a random access
// kind, size, privilege (S or U), SUM, MXR and ASID, some non-canonical, a few in Bare mode.
// Expected: miss, page fault (X/R/W by kind, MXR, U pages with SUM, S pages from U, clear A,
// clear D on a store, canonical check), access fault (PMP from tb_mmu_pmp_model.svh, fetch
// outside cacheable memory 0x8000_0000 to 0xFFFF_FFFF, Bare upper bits), the fault register
// (the faulting page reports its fault until a flush or a generation advance clears it) and the
// physical address; last, an sfence.vma with random operands must invalidate the entry exactly
// when the privileged specification's selection rule (VA, ASID, G) picks it. MPRV/MPP is
// formed outside wk_tlb (ctx_i.priv). A mismatch prints the entry, the context, the access,
// expected and got; the test fails on any mismatch or when a decision case was never reached.
// Plusargs: +trials=N (default 3000), +lookups=N (24).
module tb_mmu_tlb;

  import wk_pkg::*;
  import wk_mmu_pkg::*;

  localparam int unsigned Regions = wk_cfg_pkg::PMP_REGIONS;

  `include "tb_mmu_pmp_model.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic           [Regions-1:0][           7:0] pmp_cfg;
  logic           [Regions-1:0][PMP_WORD_W-1:0] pmp_addr;
  wk_pmp_region_t [Regions-1:0]                 pmp_region;
  wk_tlb_ctx_t                                  ctx;
  wk_tlb_req_t    [        0:0]                 req;
  wk_tlb_rsp_t    [        0:0]                 rsp;
  logic                                         walk_valid;
  wk_walk_req_t                                 walk_req;
  logic                                         walk_ready;
  logic                                         ans_valid;
  wk_walk_ans_t                                 ans;
  logic                                         sfence_valid;
  wk_sfence_t                                   sfence;
  logic                                         gen_adv;
  logic                                         fault_clr;
  logic                                         miss_evt;
  logic                                         busy;

  wk_pmp #(
      .REGIONS(Regions)
  ) u_pmp (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cfg_i   (pmp_cfg),
      .addr_i  (pmp_addr),
      .region_o(pmp_region)
  );

  wk_tlb #(
      .ENTRIES    (8),
      .PORTS      (1),
      .REG_OUT    (1'b0),
      .PMP_REGIONS(Regions),
      .REQ_BIT    (REQ_DTLB)
  ) u_tlb (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ctx_i         (ctx),
      .adue_i        (1'b0),
      .oldest_i      (1'b0),
      .pmp_i         (pmp_region),
      .req_i         (req),
      .rsp_o         (rsp),
      .walk_valid_o  (walk_valid),
      .walk_req_o    (walk_req),
      .walk_ready_i  (walk_ready),
      .ans_valid_i   (ans_valid),
      .ans_i         (ans),
      .sfence_valid_i(sfence_valid),
      .sfence_i      (sfence),
      .gen_adv_i     (gen_adv),
      .fault_clr_i   (fault_clr),
      .miss_evt_o    (miss_evt),
      .busy_o        (busy)
  );

  // ITLB form: two lookup ports, registered results (F1 to F2). Port 0 sees the same lookups as
  // the DTLB above, port 1 (the prefetch-probe port) the same address as a fetch.
  wk_tlb_req_t  [1:0] ireq;
  wk_tlb_rsp_t  [1:0] irsp;
  logic               iwalk_valid;
  wk_walk_req_t       iwalk_req;
  logic               imiss_evt;
  logic               ibusy;

  always_comb begin
    ireq[0] = req[0];
    ireq[1] = req[0];
    ireq[1].kind = ACC_FETCH;
  end

  wk_tlb #(
      .ENTRIES    (8),
      .PORTS      (2),
      .REG_OUT    (1'b1),
      .PMP_REGIONS(Regions),
      .REQ_BIT    (REQ_ITLB)
  ) u_itlb (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ctx_i         (ctx),
      .adue_i        (1'b0),
      .oldest_i      (1'b0),
      .pmp_i         (pmp_region),
      .req_i         (ireq),
      .rsp_o         (irsp),
      .walk_valid_o  (iwalk_valid),
      .walk_req_o    (iwalk_req),
      .walk_ready_i  (walk_ready),
      .ans_valid_i   (ans_valid),
      .ans_i         (ans),
      .sfence_valid_i(sfence_valid),
      .sfence_i      (sfence),
      .gen_adv_i     (gen_adv),
      .fault_clr_i   (fault_clr),
      .miss_evt_o    (imiss_evt),
      .busy_o        (ibusy)
  );

  typedef enum int unsigned {
    C_MISS,
    C_NONCANON,
    C_PF_PERM,
    C_PF_U,
    C_PF_SUM,
    C_PF_MXR_OK,
    C_PF_A,
    C_PF_D,
    C_AF_PMP,
    C_AF_PMA,
    C_BARE,
    C_BARE_AF,
    C_4K,
    C_2M,
    C_1G,
    C_FLT_PF,
    C_FLT_AF,
    C_FLT_CLR,
    C_SF_INV,
    C_SF_KEPT,
    C_N
  } case_e;

  localparam string CaseName[C_N] = '{
      "miss",
      "non-canonical",
      "page fault R/W/X",
      "page fault S page from U",
      "page fault U page from S without SUM",
      "load of an execute-only page with MXR",
      "page fault A clear",
      "page fault D clear",
      "access fault PMP",
      "access fault fetch from device memory",
      "Bare ok",
      "Bare upper bits",
      "4 KiB hit",
      "2 MiB hit",
      "1 GiB hit",
      "page fault of the fault register",
      "access fault of the fault register",
      "miss after the fault register is cleared",
      "miss after sfence.vma selected the entry",
      "hit after sfence.vma not selecting the entry"
  };

  longint unsigned case_count[C_N];
  longint unsigned checks = 0;
  longint unsigned errors = 0;
  pmp_model_cfg_t mc;
  wk_tlb_entry_t ent;
  // Fault register of the model: the walk of the trial answered a fault for this page
  bit flt_valid;
  bit flt_access;
  bit flt_cleared;  // the fault register was cleared by a flush in this trial
  bit exp_pa_valid;  // the expected physical address is defined

  function automatic longint unsigned rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic bit cacheable(longint unsigned pa);
    return pa >= 64'h8000_0000 && pa <= 64'hFFFF_FFFF;
  endfunction

  // Sign-extend a 39-bit virtual address
  function automatic longint unsigned canon(longint unsigned va);
    return va[38] ? (va | 64'hFFFF_FF80_0000_0000) : (va & 64'h0000_007F_FFFF_FFFF);
  endfunction

  function automatic int unsigned page_shift(wk_pg_size_e s);
    return (s == PG_4K) ? 12 : (s == PG_2M) ? 21 : 30;
  endfunction

  // Expected response of a lookup (Sv39 rules, doc/mmu.rst and the privileged specification)
  function automatic wk_tlb_rsp_t model_lookup(wk_tlb_ctx_t c, wk_tlb_req_t q, bit present,
                                               output case_e why);
    wk_tlb_rsp_t r = '0;
    longint unsigned va = q.vaddr;
    longint unsigned pa;
    int unsigned sh = page_shift(ent.size);
    bit match;
    bit perm;
    bit user_ok;
    pmp_why_e pw;
    exp_pa_valid = 1'b1;
    if (!c.sv39) begin
      r.paddr = q.vaddr[PADDR_W-1:0];
      pa = va & ((64'd1 << PADDR_W) - 1);
      r.access_fault = (va >> PADDR_W) != 0;
      why = r.access_fault ? C_BARE_AF : C_BARE;
      if (!r.access_fault && q.kind == ACC_FETCH && !cacheable(pa)) r.access_fault = 1'b1;
      if (!r.access_fault && !model_check(mc, pa, int'(q.size), int'(q.kind), int'(c.priv), pw))
        r.access_fault = 1'b1;
      return r;
    end
    if (canon(va) != va) begin
      r.page_fault = 1'b1;
      why = C_NONCANON;
      return r;
    end
    if (flt_valid && va[38:12] == ent.vpn && c.asid == ent.asid) begin
      r.page_fault = !flt_access;
      r.access_fault = flt_access;
      exp_pa_valid = 1'b0;
      why = flt_access ? C_FLT_AF : C_FLT_PF;
      return r;
    end
    match = present && (ent.g || ent.asid == c.asid) &&
        ((va[38:0] >> sh) == ({ent.vpn, 12'd0} >> sh));
    if (!match) begin
      r.miss = 1'b1;
      why = (flt_cleared && va[38:12] == ent.vpn && c.asid == ent.asid) ? C_FLT_CLR : C_MISS;
      return r;
    end
    case (q.kind)
      ACC_FETCH: perm = ent.x;
      ACC_LOAD:  perm = ent.r || (ent.x && c.mxr);
      default:   perm = ent.w;
    endcase
    if (q.kind == ACC_FETCH) user_ok = ent.u == (c.priv == PRIV_U);
    else user_ok = ent.u ? (c.priv == PRIV_U || c.sum) : (c.priv != PRIV_U);
    if (!perm) begin
      r.page_fault = 1'b1;
      why = C_PF_PERM;
      return r;
    end
    if (!user_ok) begin
      r.page_fault = 1'b1;
      why = (ent.u && c.priv == PRIV_S) ? C_PF_SUM : C_PF_U;
      return r;
    end
    if (!ent.a) begin
      r.page_fault = 1'b1;
      why = C_PF_A;
      return r;
    end
    if (q.kind == ACC_STORE && !ent.d) begin
      r.page_fault = 1'b1;
      why = C_PF_D;
      return r;
    end
    pa = (({20'd0, ent.ppn} << 12) >> sh << sh) | (va & ((64'd1 << sh) - 1));
    r.paddr = pa[PADDR_W-1:0];
    if (q.kind == ACC_FETCH && !cacheable(pa)) begin
      r.access_fault = 1'b1;
      why = C_AF_PMA;
      return r;
    end
    if (!model_check(mc, pa, int'(q.size), int'(q.kind), int'(c.priv), pw)) begin
      r.access_fault = 1'b1;
      why = C_AF_PMP;
      return r;
    end
    why = (q.kind == ACC_LOAD && !ent.r) ? C_PF_MXR_OK :
        (ent.size == PG_4K) ? C_4K : (ent.size == PG_2M) ? C_2M : C_1G;
    return r;
  endfunction

  // Random legal leaf: R or X, W only with R; PPN aligned to the page size; mostly in
  // cacheable memory
  function automatic wk_tlb_entry_t random_entry(longint unsigned va);
    wk_tlb_entry_t e;
    int unsigned sh;
    longint unsigned pa;
    e.size = wk_pg_size_e'($urandom_range(2));
    sh = page_shift(e.size);
    e.vpn = va[38:12];
    e.asid = 16'($urandom_range(3));
    e.g = ($urandom_range(3) == 0);
    do begin
      e.r = 1'($urandom_range(1));
      e.w = 1'($urandom_range(1));
      e.x = 1'($urandom_range(1));
    end while (!(e.r || e.x) || (e.w && !e.r));
    e.u = 1'($urandom_range(1));
    e.a = ($urandom_range(7) != 0);
    e.d = ($urandom_range(3) != 0);
    if ($urandom_range(3) != 0) pa = 64'h8000_0000 + (rand64() & 64'h7FFF_FFFF);
    else pa = rand64() & ((64'd1 << PADDR_W) - 1);
    pa = pa >> sh << sh;
    e.ppn = pa[PADDR_W-1:12];
    return e;
  endfunction

  // PMP: entry 0 a NAPOT region of 4 KiB to 4 MiB around the page with random permissions,
  // entry 1 the whole space (RWX, or random permissions), the others off
  function automatic void random_pmp(longint unsigned pa);
    int unsigned k = $urandom_range(19, 9);
    longint unsigned w = pa >> 2;
    for (int unsigned i = 0; i < ModelEntries; i++) begin
      mc.cfg[i]  = '0;
      mc.addr[i] = 0;
    end
    w = (w + longint'($urandom_range(2047)) - 64'd1024) & ((64'd1 << ModelWordW) - 1);
    mc.addr[0] = (w & ~((64'd1 << (k + 1)) - 1)) | ((64'd1 << k) - 1);
    mc.cfg[0] = {3'b000, 2'd3, 3'($urandom_range(7))};
    if (mc.cfg[0][1] && !mc.cfg[0][0]) mc.cfg[0][1] = 1'b0;  // WARL: W only with R
    mc.addr[1] = (64'd1 << ModelWordW) - 1;
    mc.cfg[1]  = ($urandom_range(3) == 0) ? {5'b00011, 3'($urandom_range(7))} : 8'h1F;
    if (mc.cfg[1][1] && !mc.cfg[1][0]) mc.cfg[1][1] = 1'b0;
    for (int unsigned i = 0; i < ModelEntries; i++) begin
      pmp_cfg[i]  = mc.cfg[i];
      pmp_addr[i] = mc.addr[i][PMP_WORD_W-1:0];
    end
  endfunction

  // Does sfence.vma with these operands invalidate the entry (privileged specification,
  // SFENCE.VMA)?
  function automatic bit sfence_selects(wk_sfence_t f);
    bit maps = tlb_model_maps(f.vpn);
    if (f.all_va && f.all_asid) return 1'b1;
    if (f.all_va) return !ent.g && ent.asid == f.asid;
    if (f.all_asid) return maps;
    return maps && !ent.g && ent.asid == f.asid;
  endfunction

  function automatic bit tlb_model_maps(wk_vpn_t vpn);
    int unsigned sh = page_shift(ent.size) - 12;
    return ({37'd0, vpn} >> sh) == ({37'd0, ent.vpn} >> sh);
  endfunction

  // Compare a response with its expected value
  task automatic compare_rsp(string name, wk_tlb_rsp_t got, wk_tlb_rsp_t exp, bit pa_valid,
                             wk_tlb_req_t q, wk_tlb_ctx_t c);
    checks++;
    if (got.miss !== exp.miss || got.page_fault !== exp.page_fault ||
        got.access_fault !== exp.access_fault ||
        (!exp.miss && !exp.page_fault && pa_valid && got.paddr !== exp.paddr)) begin
      errors++;
      if (errors <= 10) begin
        $display("MISMATCH %s va %016h kind %0d size %0d | ctx sv39 %0d priv %0d sum %0d mxr %0d",
                 name, q.vaddr, q.kind, q.size, c.sv39, c.priv, c.sum, c.mxr);
        $display("  asid %0h | expected miss %0d pf %0d af %0d pa %014h", c.asid, exp.miss,
                 exp.page_fault, exp.access_fault, exp.paddr);
        $display("  got miss %b pf %b af %b pa %014h (entry as in the DTLB line)", got.miss,
                 got.page_fault, got.access_fault, got.paddr);
      end
    end
  endtask

  task automatic check_one(bit present);
    case_e why;
    case_e why1;
    wk_tlb_rsp_t exp;
    wk_tlb_rsp_t exp1;
    wk_tlb_req_t q0;
    wk_tlb_req_t q1;
    wk_tlb_ctx_t c0;
    bit pa_valid0;
    bit pa_valid1;
    #1;
    // ireq follows req through combinational logic: sample it after the inputs settle
    q0 = ireq[0];
    q1 = ireq[1];
    c0 = ctx;
    exp1 = model_lookup(ctx, ireq[1], present, why1);
    pa_valid1 = exp_pa_valid;
    exp = model_lookup(ctx, req[0], present, why);
    pa_valid0 = exp_pa_valid;
    checks++;
    case_count[why]++;
    if (rsp[0].miss !== exp.miss || rsp[0].page_fault !== exp.page_fault ||
        rsp[0].access_fault !== exp.access_fault ||
        (!exp.miss && !exp.page_fault && exp_pa_valid && rsp[0].paddr !== exp.paddr)) begin
      errors++;
      if (errors <= 10)
        $display(
            {
              "MISMATCH (%s) va %016h kind %0d size %0d | ctx sv39 %0d priv %0d sum %0d ",
              "mxr %0d asid %0h | entry vpn %07h asid %0h g %0d size %0d ppn %011h ",
              "r%0d w%0d x%0d u%0d a%0d d%0d | fault register %0d access %0d | ",
              "pmp0 %02h %014h pmp1 %02h | expected miss %0d ",
              "pf %0d af %0d pa %014h, got miss %b pf %b af %b pa %014h"
            },
            CaseName[why],
            req[0].vaddr,
            req[0].kind,
            req[0].size,
            ctx.sv39,
            ctx.priv,
            ctx.sum,
            ctx.mxr,
            ctx.asid,
            ent.vpn,
            ent.asid,
            ent.g,
            ent.size,
            ent.ppn,
            ent.r,
            ent.w,
            ent.x,
            ent.u,
            ent.a,
            ent.d,
            flt_valid,
            flt_access,
            mc.cfg[0],
            mc.addr[0],
            mc.cfg[1],
            exp.miss,
            exp.page_fault,
            exp.access_fault,
            exp.paddr,
            rsp[0].miss,
            rsp[0].page_fault,
            rsp[0].access_fault,
            rsp[0].paddr
        );
    end
    // The ITLB registers the same lookup at the next clock edge
    @(posedge clk);
    #1;
    compare_rsp("ITLB port 0", irsp[0], exp, pa_valid0, q0, c0);
    compare_rsp("ITLB port 1", irsp[1], exp1, pa_valid1, q1, c0);
  endtask

  int unsigned n_trials;
  int unsigned n_lookups;

  initial begin
    if (!$value$plusargs("trials=%d", n_trials)) n_trials = 3000;
    if (!$value$plusargs("lookups=%d", n_lookups)) n_lookups = 24;
    for (int unsigned c = 0; c < C_N; c++) case_count[c] = 0;
    pmp_cfg = '0;
    pmp_addr = '0;
    ctx = '0;
    req = '0;
    walk_ready = 1'b0;
    ans_valid = 1'b0;
    ans = '0;
    sfence_valid = 1'b0;
    sfence = '0;
    gen_adv = 1'b0;
    fault_clr = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int unsigned t = 0; t < n_trials; t++) begin
      automatic longint unsigned va;
      automatic int unsigned sh;
      automatic int unsigned wait_cycles;
      // Flush every entry, the outstanding miss and the fault register
      @(negedge clk);
      sfence_valid = 1'b1;
      sfence = '0;
      sfence.all_va = 1'b1;
      sfence.all_asid = 1'b1;
      gen_adv = 1'b1;
      req = '0;
      @(negedge clk);
      sfence_valid = 1'b0;
      gen_adv = 1'b0;
      // Miss on a random page and answer its walk
      va = canon(rand64());
      ent = random_entry(va);
      // One trial in four answers the walk with a fault instead of a leaf
      flt_valid = ($urandom_range(3) == 0);
      flt_access = 1'($urandom_range(1));
      flt_cleared = 1'b0;
      if (flt_valid) ent.g = 1'b0;
      random_pmp({8'd0, ent.ppn, 12'd0});
      ctx.sv39 = 1'b1;
      ctx.priv = PRIV_S;
      ctx.asid = ent.asid;
      req[0].valid = 1'b1;
      req[0].vaddr = va;
      req[0].kind = ACC_LOAD;
      req[0].size = 2'd0;
      walk_ready = 1'b1;
      wait_cycles = 0;
      #1;
      while (!walk_valid && wait_cycles < 8) begin
        @(negedge clk);
        wait_cycles++;
      end
      if (!walk_valid || walk_req.vpn !== va[38:12]) begin
        errors++;
        $display({"MISMATCH walk request: va %016h, expected a request of vpn %07h, ",
                  "got valid %b vpn %07h"}, va, va[38:12], walk_valid, walk_req.vpn);
        walk_ready = 1'b0;
        req = '0;
        continue;
      end
      if (!iwalk_valid || iwalk_req.vpn !== va[38:12]) begin
        errors++;
        $display("MISMATCH ITLB walk request: va %016h, got valid %b vpn %07h", va, iwalk_valid,
                 iwalk_req.vpn);
      end
      @(negedge clk);
      walk_ready = 1'b0;
      req = '0;
      ans_valid = 1'b1;
      ans = '0;
      ans.dest = N_REQ'((1 << REQ_DTLB) | (1 << REQ_ITLB));
      ans.entry = ent;
      ans.fault = flt_valid;
      ans.access = flt_valid && flt_access;
      @(negedge clk);
      ans_valid = 1'b0;
      sh = page_shift(ent.size);
      // Lookups
      for (int unsigned l = 0; l < n_lookups; l++) begin
        automatic longint unsigned lva;
        automatic int unsigned s = $urandom_range(3);
        lva = (va >> sh << sh) | (rand64() & ((64'd1 << sh) - 1));
        case ($urandom_range(
            15
        ))
          0: lva = canon(lva ^ (64'd1 << $urandom_range(38, sh)));  // another page
          1: lva = lva ^ (64'd1 << $urandom_range(63, 39));  // non-canonical
          default: ;
        endcase
        lva = lva >> s << s;
        ctx.sv39 = ($urandom_range(15) != 0);
        ctx.priv = ($urandom_range(1) == 0) ? PRIV_S : PRIV_U;
        if (!ctx.sv39 && $urandom_range(1) == 0) ctx.priv = PRIV_M;
        ctx.sum = 1'($urandom_range(1));
        ctx.mxr = 1'($urandom_range(1));
        ctx.asid = ($urandom_range(3) == 0) ? 16'($urandom_range(3)) : ent.asid;
        req[0].valid = 1'b1;
        req[0].vaddr = lva;
        req[0].kind = wk_acc_kind_e'($urandom_range(2));
        req[0].size = s[1:0];
        check_one(!flt_valid && !flt_cleared);
        @(negedge clk);
        // A flush other than a replay clears the fault register: the page misses again
        if (flt_valid && l == n_lookups / 2) begin
          req = '0;
          // a flush other than a replay, or a generation advance (satp write, sfence.vma)
          if ($urandom_range(1) == 0) fault_clr = 1'b1;
          else gen_adv = 1'b1;
          @(negedge clk);
          fault_clr = 1'b0;
          gen_adv = 1'b0;
          flt_valid = 1'b0;
          flt_cleared = 1'b1;
          ctx.sv39 = 1'b1;
          ctx.asid = ent.asid;
          req[0].valid = 1'b1;
          req[0].vaddr = va;
          req[0].kind = ACC_LOAD;
          req[0].size = 2'd0;
          check_one(1'b0);
          @(negedge clk);
        end
      end
      req = '0;
      // sfence.vma with random operands, then a lookup of the page: a miss exactly when the
      // fence selected the entry
      if (!flt_valid && !flt_cleared) begin
        automatic wk_sfence_t f = '0;
        automatic bit sel;
        automatic case_e sf_why;
        f.all_va = 1'($urandom_range(1));
        f.all_asid = 1'($urandom_range(1));
        f.vpn = ($urandom_range(1) == 0) ? ent.vpn ^ 27'($urandom_range((1 << sh) - 1) >> 12) :
            27'(rand64());
        f.asid = ($urandom_range(1) == 0) ? ent.asid : 16'($urandom_range(3));
        sel = sfence_selects(f);
        @(negedge clk);
        sfence_valid = 1'b1;
        sfence = f;
        gen_adv = 1'b1;
        @(negedge clk);
        sfence_valid = 1'b0;
        gen_adv = 1'b0;
        ctx.sv39 = 1'b1;
        ctx.priv = PRIV_S;
        ctx.sum = 1'b1;
        ctx.mxr = 1'b1;
        ctx.asid = ent.asid;
        req[0].valid = 1'b1;
        req[0].vaddr = va;
        req[0].kind = ACC_LOAD;
        req[0].size = 2'd0;
        #1;
        sf_why = sel ? C_SF_INV : C_SF_KEPT;
        case_count[sf_why]++;
        if (rsp[0].miss !== sel) begin
          errors++;
          if (errors <= 10)
            $display(
                {
                  "MISMATCH sfence.vma all_va %0d all_asid %0d vpn %07h asid %0h | entry vpn ",
                  "%07h asid %0h g %0d size %0d | lookup va %016h: expected miss %0d, got %b"
                },
                f.all_va,
                f.all_asid,
                f.vpn,
                f.asid,
                ent.vpn,
                ent.asid,
                ent.g,
                ent.size,
                va,
                sel,
                rsp[0].miss
            );
        end
        check_one(!sel);
        @(negedge clk);
        req = '0;
      end
    end
    $display("tb_mmu_tlb: %0d trials, %0d checks, %0d mismatches", n_trials, checks, errors);
    for (int unsigned c = 0; c < C_N; c++) $display("  %-40s %0d", CaseName[c], case_count[c]);
    if (errors != 0) $fatal(1, "tb_mmu_tlb: FAIL, %0d mismatches", errors);
    for (int unsigned c = 0; c < C_N; c++)
    if (case_count[c] == 0) $fatal(1, "tb_mmu_tlb: FAIL, case '%s' never reached", CaseName[c]);
    $display("tb_mmu_tlb: PASS");
    $finish;
  end

endmodule
