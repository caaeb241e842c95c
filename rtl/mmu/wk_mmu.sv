// wk_mmu: the memory management unit (doc/mmu.rst): ITLB (two lookup ports, registered F1 to
// F2), DTLB (one combinational M2 port), the shared L2 TLB, merging of same-page misses,
// N_WALK walkers, the walk cache, the decoded PMP regions, sfence.vma capture and flush, and
// the generation advance (a satp write or an sfence.vma) that makes every walk in flight stale.
// Handshakes: TLB walk requests and PTE reads are valid/ready; walk answers, PTE responses,
// the sfence.vma operands and its commit pulse have no ready. Latency: a TLB miss is granted
// into the L2 TLB read (L0) and compared in L1: a hit answers in L1; a miss starts a walk
// there, which takes per level one PTE read (PMP check and request in the same cycle) and one
// answer cycle. A TLB is written at the end of the answer cycle.
module wk_mmu
  import wk_pkg::*;
  import wk_mmu_pkg::*;
  import wk_dc_pkg::*;
#(
    parameter int unsigned ITLB_ENTRIES = wk_cfg_pkg::ITLB_ENTRIES,
    parameter int unsigned DTLB_ENTRIES = wk_cfg_pkg::DTLB_ENTRIES,
    parameter int unsigned N_WALK = wk_cfg_pkg::WALKERS,
    parameter int unsigned WCACHE_ENTRIES = wk_cfg_pkg::WCACHE_ENTRIES,
    parameter int unsigned L2TLB_ENTRIES = wk_cfg_pkg::L2TLB_ENTRIES,
    parameter int unsigned L2TLB_WAYS = 4,
    parameter int unsigned PMP_REGIONS = wk_cfg_pkg::PMP_REGIONS
) (
    // Clocks: the walkers run on clk_walk_i, which the power controller gates with
    // mmu_pmu_busy_o (high from the L2 TLB lookup that may start a walk until the walk ends)
    input  logic                                            clk_i,
    input  logic                                            clk_walk_i,
    input  logic                                            rst_ni,
    // Architectural state and recovery
    input  wk_csr_state_t                                   csr_state_i,
    input  logic                                            csr_mmu_adue_i,          // menvcfg.ADUE
    input  logic          [PMP_REGIONS-1:0][           7:0] csr_mmu_pmp_cfg_i,
    input  logic          [PMP_REGIONS-1:0][PMP_WORD_W-1:0] csr_mmu_pmp_addr_i,
    input  wk_flush_t                                       rob_flush_i,
    // Fetch translation: port 0 demand (starts walks), port 1 prefetch probes
    input  wk_tlb_req_t   [            1:0]                 ifu_mmu_itlb_req_i,
    output wk_tlb_rsp_t   [            1:0]                 mmu_ifu_itlb_rsp_o,
    output wk_fetch_pmp_t                                   mmu_ifu_itlb_pmp_o,      // port 0, F2
    // Load/store translation (M2)
    input  wk_tlb_req_t                                     lsu_mmu_dtlb_req_i,
    input  logic                                            lsu_mmu_dtlb_oldest_i,
    output wk_tlb_rsp_t                                     mmu_lsu_dtlb_rsp_o,
    // A walk answered the DTLB or the generation advanced (register, one cycle later)
    output logic                                            mmu_lsu_dtlb_wake_o,
    // sfence.vma: operands when issued, pulse when committed
    input  logic                                            lsu_mmu_sfence_valid_i,
    input  wk_sfence_t                                      lsu_mmu_sfence_i,
    input  logic                                            rob_mmu_sfence_i,
    // PTE reads and A/D updates through the D-cache (one op per walker in flight; results per
    // walker ID; wake-up of an op told to wait)
    output logic                                            mmu_dc_walk_valid_o,
    output wk_dcw_req_t                                     mmu_dc_walk_req_o,
    input  logic                                            dc_mmu_walk_ready_i,
    input  wk_dcw_rsp_t   [      DCW_N-1:0]                 dc_mmu_walk_rsp_i,
    input  logic                                            dc_mmu_walk_wake_i,
    // PTE reads over AXI (D-cache misses), one port per walker
    output logic          [     N_WALK-1:0]                 mmu_biu_walk_valid_o,
    input  logic          [     N_WALK-1:0]                 biu_mmu_walk_ready_i,
    output wk_paddr_t     [     N_WALK-1:0]                 mmu_biu_walk_paddr_o,
    input  logic          [     N_WALK-1:0]                 biu_mmu_walk_valid_i,
    input  wk_dev_rsp_t   [     N_WALK-1:0]                 biu_mmu_walk_rsp_i,
    // Events and the walkers' clock enable
    output wk_events_t                                      mmu_csr_events_o,
    output logic                                            mmu_pmu_busy_o
);

  if (N_WALK < 1 || N_WALK > 2 || N_WALK > DCW_N) begin : g_bad_walk
    $error("wk_mmu: N_WALK must be 1 or 2 (the AXI and D-cache ID maps have two walker IDs)");
  end

  localparam logic [3:0] SatpModeSv39 = 4'd8;

  // ---------------------------------------------------------------------------------------
  // Translation contexts, generation, sfence.vma
  // ---------------------------------------------------------------------------------------
  wk_tlb_ctx_t itlb_ctx;
  wk_tlb_ctx_t dtlb_ctx;
  logic        sv39;

  assign sv39 = (csr_state_i.satp_mode == SatpModeSv39);

  always_comb begin
    itlb_ctx.dbg  = csr_state_i.debug_mode;
    itlb_ctx.sv39 = sv39 && (csr_state_i.priv != PRIV_M);
    itlb_ctx.priv = csr_state_i.priv;
    itlb_ctx.sum  = csr_state_i.sum;
    itlb_ctx.mxr  = csr_state_i.mxr;
    itlb_ctx.asid = csr_state_i.satp_asid;
    dtlb_ctx.dbg  = csr_state_i.debug_mode;
    dtlb_ctx.sv39 = sv39 && (csr_state_i.ld_st_priv != PRIV_M);
    dtlb_ctx.priv = csr_state_i.ld_st_priv;
    dtlb_ctx.sum  = csr_state_i.sum;
    dtlb_ctx.mxr  = csr_state_i.mxr;
    dtlb_ctx.asid = csr_state_i.satp_asid;
  end

  // satp as last seen: a change (the cycle after the CSR write commits) advances the generation.
  logic [63:0] satp_now;
  logic [63:0] satp_q;
  logic        satp_chg;

  assign satp_now = {csr_state_i.satp_mode, csr_state_i.satp_asid, csr_state_i.satp_ppn};
  assign satp_chg = (satp_now != satp_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      satp_q <= '0;
    end else begin
      satp_q <= satp_now;
    end
  end

  // Operands of the issued sfence.vma; a second one before the commit makes it a full flush.
  logic       sf_valid_q;
  wk_sfence_t sf_q;
  wk_sfence_t sf_apply;
  logic       sf_commit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sf_valid_q <= 1'b0;
    end else if (rob_flush_i.valid || rob_mmu_sfence_i) begin
      sf_valid_q <= 1'b0;
    end else if (lsu_mmu_sfence_valid_i) begin
      sf_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lsu_mmu_sfence_valid_i && !rob_flush_i.valid && !rob_mmu_sfence_i) begin
      sf_q <= lsu_mmu_sfence_i;
      if (sf_valid_q) begin
        sf_q.all_va   <= 1'b1;
        sf_q.all_asid <= 1'b1;
      end
    end
  end

  // A commit without captured operands (never expected) flushes everything.
  always_comb begin
    sf_apply = sf_q;
    if (!sf_valid_q) begin
      sf_apply.all_va   = 1'b1;
      sf_apply.all_asid = 1'b1;
    end
  end
  assign sf_commit = rob_mmu_sfence_i;

  // Generation advance: each walker marks the walk it has in flight stale
  logic gen_adv;

  assign gen_adv = sf_commit || satp_chg;

  logic fault_clr;
  assign fault_clr = rob_flush_i.valid && (rob_flush_i.kind != FLUSH_REPLAY);

  // ---------------------------------------------------------------------------------------
  // PMP regions
  // ---------------------------------------------------------------------------------------
  wk_pmp_region_t [PMP_REGIONS-1:0] pmp;

  wk_pmp #(
      .REGIONS(PMP_REGIONS)
  ) u_pmp (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .cfg_i   (csr_mmu_pmp_cfg_i),
      .addr_i  (csr_mmu_pmp_addr_i),
      .region_o(pmp)
  );

  // ---------------------------------------------------------------------------------------
  // TLBs
  // ---------------------------------------------------------------------------------------
  logic          [N_REQ-1:0] tlb_req_valid;
  wk_walk_req_t  [N_REQ-1:0] tlb_req;
  logic          [N_REQ-1:0] tlb_req_ready;
  logic          [N_REQ-1:0] tlb_ans_valid;
  wk_walk_ans_t  [N_REQ-1:0] tlb_ans;
  logic          [N_REQ-1:0] tlb_miss_evt;
  logic          [N_REQ-1:0] tlb_busy;
  wk_fetch_pmp_t             dtlb_fetch_pmp;  // the DTLB has no fetch window

  wk_tlb #(
      .ENTRIES    (ITLB_ENTRIES),
      .PORTS      (2),
      .REG_OUT    (1'b1),
      .PMP_REGIONS(PMP_REGIONS),
      .REQ_BIT    (REQ_ITLB),
      .FETCH_PMP  (1'b1)
  ) u_itlb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctx_i         (itlb_ctx),
      .adue_i        (csr_mmu_adue_i),
      .oldest_i      (1'b0),
      .pmp_i         (pmp),
      .req_i         (ifu_mmu_itlb_req_i),
      .rsp_o         (mmu_ifu_itlb_rsp_o),
      .fetch_pmp_o   (mmu_ifu_itlb_pmp_o),
      .walk_valid_o  (tlb_req_valid[REQ_ITLB]),
      .walk_req_o    (tlb_req[REQ_ITLB]),
      .walk_ready_i  (tlb_req_ready[REQ_ITLB]),
      .ans_valid_i   (tlb_ans_valid[REQ_ITLB]),
      .ans_i         (tlb_ans[REQ_ITLB]),
      .sfence_valid_i(sf_commit),
      .sfence_i      (sf_apply),
      .gen_adv_i     (gen_adv),
      .fault_clr_i   (fault_clr),
      .miss_evt_o    (tlb_miss_evt[REQ_ITLB]),
      .busy_o        (tlb_busy[REQ_ITLB])
  );

  wk_tlb #(
      .ENTRIES    (DTLB_ENTRIES),
      .PORTS      (1),
      .REG_OUT    (1'b0),
      .PMP_REGIONS(PMP_REGIONS),
      .REQ_BIT    (REQ_DTLB)
  ) u_dtlb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctx_i         (dtlb_ctx),
      .adue_i        (csr_mmu_adue_i),
      .oldest_i      (lsu_mmu_dtlb_oldest_i),
      .pmp_i         (pmp),
      .req_i         (lsu_mmu_dtlb_req_i),
      .rsp_o         (mmu_lsu_dtlb_rsp_o),
      .fetch_pmp_o   (dtlb_fetch_pmp),
      .walk_valid_o  (tlb_req_valid[REQ_DTLB]),
      .walk_req_o    (tlb_req[REQ_DTLB]),
      .walk_ready_i  (tlb_req_ready[REQ_DTLB]),
      .ans_valid_i   (tlb_ans_valid[REQ_DTLB]),
      .ans_i         (tlb_ans[REQ_DTLB]),
      .sfence_valid_i(sf_commit),
      .sfence_i      (sf_apply),
      .gen_adv_i     (gen_adv),
      .fault_clr_i   (fault_clr),
      .miss_evt_o    (tlb_miss_evt[REQ_DTLB]),
      .busy_o        (tlb_busy[REQ_DTLB])
  );

  // Wake-up of the LSU's ops waiting for a translation: the cycle after an answer reaches the
  // DTLB (its fill or fault register is seen by a lookup from that cycle on) or after a
  // generation advance (the outstanding miss is dropped: a waiting op misses again and starts
  // a new walk). A register, so the LSU's waits see no MMU logic in front of them.
  logic dtlb_wake_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dtlb_wake_q <= 1'b0;
    else dtlb_wake_q <= gen_adv || (tlb_ans_valid[REQ_DTLB] && tlb_ans[REQ_DTLB].dest[REQ_DTLB]);
  end

  assign mmu_lsu_dtlb_wake_o = dtlb_wake_q;

  // ---------------------------------------------------------------------------------------
  // Arbitration into the L2 TLB (stage L0: set read), then L1: an L2 hit answers the
  // requester; a miss merges into a walk of the same page, else takes the lowest free walker,
  // else waits in L1 (the read data stay valid: no other read is made meanwhile).
  // ---------------------------------------------------------------------------------------
  logic          [N_WALK-1:0]            ptw_ready;
  logic          [N_WALK-1:0]            ptw_mergeable;
  wk_walk_req_t  [N_WALK-1:0]            ptw_cur;
  logic          [N_WALK-1:0]            ptw_ans_valid;
  wk_walk_ans_t  [N_WALK-1:0]            ptw_ans;
  logic          [ N_REQ-1:0]            arb_req;
  logic          [ N_REQ-1:0]            arb_gnt;
  logic                                  arb_accept;
  wk_walk_req_t                          gnt_req;
  logic                                  s1_valid_q;
  wk_walk_req_t                          s1_req_q;
  logic          [ N_REQ-1:0]            s1_dest_q;
  logic                                  s1_hit;  // an L2 TLB entry matches ...
  logic                                  s1_ad_bad;  // ... but needs A or D set (ADUE)
  logic                                  s1_use;  // ... and answers the requester
  logic                                  s1_inval;  // the entry is dropped: the walk replaces it
  wk_tlb_entry_t                         s1_entry;
  logic                                  s1_miss;
  logic                                  s1_move;  // L1 empties at the end of the cycle
  logic                                  l2_hit_ans;
  logic          [N_WALK-1:0]            merge_hit;
  logic          [N_WALK-1:0]            gnt_merge;  // one-hot: the walker L1 merges into
  logic          [N_WALK-1:0]            free_first;  // one-hot: the lowest free walker
  logic          [N_WALK-1:0]            alloc;
  logic          [N_WALK-1:0][N_REQ-1:0] ptw_merge;
  logic          [N_WALK-1:0]            ptw_leaf;
  logic          [N_WALK-1:0]            l2_fill_sel;  // one fill per cycle: the lowest walker
  logic                                  l2_fill;
  wk_tlb_entry_t                         l2_fill_entry;

  // L2 TLB fills: the leaves the walkers answer with (they take the RAM port)
  always_comb begin
    for (int unsigned w = 0; w < N_WALK; w++) ptw_leaf[w] = ptw_ans_valid[w] && !ptw_ans[w].fault;
  end
  assign l2_fill_sel = ptw_leaf & ~(ptw_leaf - N_WALK'(1));
  assign l2_fill = |ptw_leaf;

  always_comb begin
    l2_fill_entry = '0;
    for (int unsigned w = 0; w < N_WALK; w++) begin
      if (l2_fill_sel[w]) l2_fill_entry = l2_fill_entry | ptw_ans[w].entry;
    end
  end

  // L1 of the lookup
  assign free_first = ptw_ready & ~(ptw_ready - N_WALK'(1));

  always_comb begin
    for (int unsigned w = 0; w < N_WALK; w++) begin
      merge_hit[w] = ptw_mergeable[w] && (ptw_cur[w].vpn == s1_req_q.vpn)
          && (ptw_cur[w].asid == s1_req_q.asid);
    end
  end

  // A generation advance drops the lookup in L1 (its TLB has dropped its miss). Under ADUE an
  // entry whose A bit, or D bit for a store, is clear does not answer: the lookup walks, which
  // sets the bit, and the entry is invalidated when the walk starts (the walk's leaf replaces it).
  assign s1_ad_bad = csr_mmu_adue_i && (!s1_entry.a || (s1_req_q.exact && !s1_entry.d));
  assign s1_use = s1_hit && !s1_ad_bad;
  assign l2_hit_ans = s1_valid_q && s1_use && !gen_adv;
  assign s1_miss = s1_valid_q && !s1_use && !gen_adv;
  assign s1_inval = s1_miss && s1_hit && ((merge_hit != '0) || (ptw_ready != '0));
  assign gnt_merge = merge_hit & ~(merge_hit - N_WALK'(1));
  assign alloc = (s1_miss && (merge_hit == '0)) ? free_first : '0;
  assign s1_move = !s1_valid_q || gen_adv || s1_use || (merge_hit != '0) || (ptw_ready != '0);

  always_comb begin
    for (int unsigned w = 0; w < N_WALK; w++) begin
      ptw_merge[w] = (s1_miss && gnt_merge[w]) ? s1_dest_q : '0;
    end
  end

  // L0: no lookup starts in a generation-advance cycle (it would be stale at once), in a fill
  // cycle (the fill has the RAM port) or while L1 waits for a walker.
  always_comb begin
    for (int unsigned r = 0; r < N_REQ; r++) begin
      arb_req[r] = tlb_req_valid[r] && s1_move && !gen_adv && !l2_fill;
    end
  end

  wk_arb_rr #(
      .N(N_REQ)
  ) u_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (arb_req),
      .accept_i(arb_accept),
      .gnt_o   (arb_gnt)
  );

  assign arb_accept = |arb_gnt;
  assign tlb_req_ready = arb_gnt;

  always_comb begin
    gnt_req = '0;
    for (int unsigned r = 0; r < N_REQ; r++) begin
      if (arb_gnt[r]) gnt_req = gnt_req | tlb_req[r];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (s1_move) begin
      s1_valid_q <= arb_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arb_accept) begin
      s1_req_q  <= gnt_req;
      s1_dest_q <= arb_gnt;
    end
  end

  wk_mmu_l2tlb #(
      .ENTRIES(L2TLB_ENTRIES),
      .WAYS   (L2TLB_WAYS)
  ) u_l2tlb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lk_valid_i  (arb_accept),
      .lk_vpn_i    (gnt_req.vpn),
      .s1_vpn_i    (s1_req_q.vpn),
      .s1_asid_i   (s1_req_q.asid),
      .s1_hit_o    (s1_hit),
      .s1_entry_o  (s1_entry),
      .s1_inval_i  (s1_inval),
      .fill_i      (l2_fill),
      .fill_entry_i(l2_fill_entry),
      .sf_valid_i  (sf_commit),
      .sf_i        (sf_apply)
  );

  // ---------------------------------------------------------------------------------------
  // Walk cache
  // ---------------------------------------------------------------------------------------
  logic                  wc_hit;
  wk_ppn_t               wc_ptr;
  logic     [N_WALK-1:0] ptw_wc_fill;
  wk_ppn_t  [N_WALK-1:0] ptw_wc_ptr;
  logic     [N_WALK-1:0] wc_fill_sel;  // one fill per cycle: the lowest walker
  logic                  wc_fill;
  wk_vpn_t               wc_fill_vpn;
  wk_asid_t              wc_fill_asid;
  wk_ppn_t               wc_fill_ptr;

  assign wc_fill_sel = ptw_wc_fill & ~(ptw_wc_fill - N_WALK'(1));
  assign wc_fill = |ptw_wc_fill;

  always_comb begin
    wc_fill_vpn  = '0;
    wc_fill_asid = '0;
    wc_fill_ptr  = '0;
    for (int unsigned w = 0; w < N_WALK; w++) begin
      if (wc_fill_sel[w]) begin
        wc_fill_vpn  = wc_fill_vpn | ptw_cur[w].vpn;
        wc_fill_asid = wc_fill_asid | ptw_cur[w].asid;
        wc_fill_ptr  = wc_fill_ptr | ptw_wc_ptr[w];
      end
    end
  end

  wk_mmu_wcache #(
      .ENTRIES(WCACHE_ENTRIES)
  ) u_wcache (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lk_vpn_i      (s1_req_q.vpn),
      .lk_asid_i     (s1_req_q.asid),
      .lk_hit_o      (wc_hit),
      .lk_ptr_o      (wc_ptr),
      .fill_i        (wc_fill),
      .fill_vpn_i    (wc_fill_vpn),
      .fill_asid_i   (wc_fill_asid),
      .fill_ptr_i    (wc_fill_ptr),
      .sfence_valid_i(sf_commit),
      .sfence_i      (sf_apply)
  );

  // ---------------------------------------------------------------------------------------
  // Walkers
  // ---------------------------------------------------------------------------------------
  logic        [N_WALK-1:0] ptw_busy;
  logic        [N_WALK-1:0] ptw_dc_valid;
  wk_dcw_req_t [N_WALK-1:0] ptw_dc_req;
  logic        [N_WALK-1:0] ptw_dc_ready;
  logic        [N_WALK-1:0] dc_arb_gnt;  // one-hot: the walker offered to the D-cache

  // One D-cache port for the walkers, round robin among the walkers that offer an op. A walker
  // holds its offer until the cache takes it; the cache takes a walker op within a bounded
  // number of cycles (doc/dcache.rst, Walker port), so each walker is served within N_WALK such
  // waits.
  if (N_WALK > 1) begin : g_dc_arb
    wk_arb_rr #(
        .N(N_WALK)
    ) u_dc_arb (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (ptw_dc_valid),
        .accept_i(mmu_dc_walk_valid_o && dc_mmu_walk_ready_i),
        .gnt_o   (dc_arb_gnt)
    );
  end else begin : g_dc_one
    assign dc_arb_gnt = ptw_dc_valid;
  end

  // Results of walker IDs above N_WALK never come.
  if (N_WALK < DCW_N) begin : g_dc_ids
    logic unused_dc_rsp;
    assign unused_dc_rsp = ^dc_mmu_walk_rsp_i[DCW_N-1:N_WALK];
  end

  assign mmu_dc_walk_valid_o = |dc_arb_gnt;
  assign ptw_dc_ready = dc_arb_gnt & {N_WALK{dc_mmu_walk_ready_i}};

  always_comb begin
    mmu_dc_walk_req_o = '0;
    for (int unsigned w = 0; w < N_WALK; w++) begin
      if (dc_arb_gnt[w]) mmu_dc_walk_req_o = mmu_dc_walk_req_o | ptw_dc_req[w];
    end
  end

  for (genvar w = 0; w < N_WALK; w++) begin : g_ptw
    wk_mmu_ptw #(
        .PMP_REGIONS(PMP_REGIONS),
        .ID         (w)
    ) u_ptw (
        .clk_i        (clk_walk_i),
        .rst_ni       (rst_ni),
        .req_valid_i  (alloc[w]),
        .req_i        (s1_req_q),
        .req_dest_i   (s1_dest_q),
        .req_level_i  (wc_hit ? 2'd0 : 2'd2),
        .req_ptr_i    (wc_hit ? wc_ptr : csr_state_i.satp_ppn),
        .req_ready_o  (ptw_ready[w]),
        .merge_i      (ptw_merge[w]),
        .mergeable_o  (ptw_mergeable[w]),
        .cur_o        (ptw_cur[w]),
        .gen_adv_i    (gen_adv),
        .adue_i       (csr_mmu_adue_i),
        .pmp_i        (pmp),
        .dc_valid_o   (ptw_dc_valid[w]),
        .dc_req_o     (ptw_dc_req[w]),
        .dc_ready_i   (ptw_dc_ready[w]),
        .dc_rsp_i     (dc_mmu_walk_rsp_i[w]),
        .dc_wake_i    (dc_mmu_walk_wake_i),
        .rd_valid_o   (mmu_biu_walk_valid_o[w]),
        .rd_paddr_o   (mmu_biu_walk_paddr_o[w]),
        .rd_ready_i   (biu_mmu_walk_ready_i[w]),
        .rsp_valid_i  (biu_mmu_walk_valid_i[w]),
        .rsp_i        (biu_mmu_walk_rsp_i[w]),
        .wc_fill_o    (ptw_wc_fill[w]),
        .wc_fill_ptr_o(ptw_wc_ptr[w]),
        .ans_valid_o  (ptw_ans_valid[w]),
        .ans_o        (ptw_ans[w]),
        .busy_o       (ptw_busy[w])
    );
  end

  // Answers: each TLB has one miss outstanding, so at most one walker or the L2 TLB answers it
  // in a cycle.
  always_comb begin
    for (int unsigned t = 0; t < N_REQ; t++) begin
      tlb_ans_valid[t] = l2_hit_ans && s1_dest_q[t];
      tlb_ans[t] = '0;
      if (l2_hit_ans && s1_dest_q[t]) begin
        tlb_ans[t].dest  = s1_dest_q;
        tlb_ans[t].entry = s1_entry;
      end
      for (int unsigned w = 0; w < N_WALK; w++) begin
        if (ptw_ans_valid[w] && ptw_ans[w].dest[t]) begin
          tlb_ans_valid[t] = 1'b1;
          tlb_ans[t] = tlb_ans[t] | ptw_ans[w];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Events and clock enable
  // ---------------------------------------------------------------------------------------
  always_comb begin
    mmu_csr_events_o = '0;
    mmu_csr_events_o[int'(EVT_ITLB_MISS)] = tlb_miss_evt[REQ_ITLB];
    mmu_csr_events_o[int'(EVT_DTLB_MISS)] = tlb_miss_evt[REQ_DTLB];
  end

  assign mmu_pmu_busy_o = (ptw_busy != '0) || (tlb_busy != '0) || s1_valid_q;

  // Only the translation fields of the CSR state and the kind of a flush are used here.
  logic unused_state;
  assign unused_state = ^{dtlb_fetch_pmp, csr_state_i.fs, csr_state_i.frm, csr_state_i.wkctrl,
                          csr_state_i.ucnt_read_ok, rob_flush_i.pc};

endmodule
