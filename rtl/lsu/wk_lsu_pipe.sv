// wk_lsu_pipe: the AGU pipeline of the load-store unit. M1: address add and the choice of the
// pipeline op (the issued op, else an LQ replay) and of the cache access (drain when the SQ is
// full, else the issued load or store, else atomic, drain, LQ replay, SQ probe replay), offered
// to the D-cache; the load-wait bit of the op. M2: DTLB, exception and PMA checks, SQ search
// of a load (speculative past unknown store addresses unless the load waits), SQ address write
// of a store. M3: outcome from the search and the cache response, forwarding and alignment,
// load speculation report, LQ/SQ/atomic updates, the store's LQ search request. W: registered
// result bus 3 and completion port 0. Latency: an issued load hit is on bus 3 three cycles
// after M1.
module wk_lsu_pipe
  import wk_pkg::*;
  import wk_lsu_pkg::*;
  import wk_dc_pkg::*;
  import wk_mmu_pkg::*;
#(
    parameter int unsigned SQ_N = wk_cfg_pkg::SQ_ENTRIES
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Issue, recovery, CSR state
    input  wk_exec_req_t                                   isu_lsu_req_i,
    // Broadcasts: only the kill and mask fields of the recovery messages, and the privilege
    // and translation fields of the CSR state, are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wk_br_update_t                                  br_i,
    input  wk_flush_t                                      flush_i,
    input  wk_csr_state_t                                  csr_state_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // LQ replay candidate
    input  logic                                           lq_rp_valid_i,
    input  logic          [     LQ_IDX_W-1:0]              lq_rp_idx_i,
    input  wk_vaddr_t                                      lq_rp_vaddr_i,
    input  logic          [      PADDR_W-1:0]              lq_rp_paddr_i,
    input  logic          [              1:0]              lq_rp_size_i,
    input  logic                                           lq_rp_zext_i,
    input  logic                                           lq_rp_fp_i,
    input  logic                                           lq_rp_we_i,
    input  wk_preg_t                                       lq_rp_pdst_i,
    input  wk_rob_ptr_t                                    lq_rp_rob_ptr_i,
    input  wk_sq_ptr_t                                     lq_rp_sq_ptr_i,
    input  wk_br_mask_t                                    lq_rp_br_mask_i,
    output logic                                           lq_rp_take_o,
    // Load-wait predictor: the pipeline op's LQ entry in M1 and its wait bit
    output logic          [     LQ_IDX_W-1:0]              m1_lq_idx_o,
    input  logic                                           m1_lwait_i,
    // SQ probe replay candidate
    input  logic                                           sq_pr_valid_i,
    input  logic          [     SQ_IDX_W-1:0]              sq_pr_idx_i,
    input  logic          [    DC_VIDX_W-1:0]              sq_pr_vidx_i,
    input  logic          [      PADDR_W-1:0]              sq_pr_paddr_i,
    input  wk_br_mask_t                                    sq_pr_br_mask_i,
    output logic                                           sq_pr_take_o,
    // Drain candidate
    input  logic                                           sq_full_i,
    input  logic                                           dr_valid_i,
    input  logic          [     SQ_IDX_W-1:0]              dr_idx_i,
    input  logic          [      PADDR_W-1:0]              dr_paddr_i,
    input  logic          [    DC_VIDX_W-1:0]              dr_vidx_i,
    input  logic          [              1:0]              dr_size_i,
    input  logic          [              7:0]              dr_be_i,
    input  wk_xlen_t                                       dr_wdata_i,
    output logic                                           dr_take_o,
    output logic                                           dr_inflight_o,
    output logic                                           dr_rsp_o,
    output logic          [     SQ_IDX_W-1:0]              dr_rsp_idx_o,
    // Atomic sequencer access
    input  logic                                           at_req_valid_i,
    input  wk_dc_req_t                                     at_req_i,
    input  logic          [      PADDR_W-1:0]              at_paddr_i,
    output logic                                           at_take_o,
    output logic                                           at_rsp_o,
    // Late path: bus slot of the issued load in M1
    output logic                                           m1_load_o,
    input  logic                                           late_claim_i,
    // DTLB (M2), sfence.vma operands (M1), replay of a DTLB miss (W)
    output wk_tlb_req_t                                    lsu_mmu_dtlb_req_o,
    input  wk_tlb_rsp_t                                    mmu_lsu_dtlb_rsp_i,
    input  wk_rob_ptr_t                                    rob_head_i,
    input  logic                                           rob_head_valid_i,
    output logic                                           dtlb_oldest_o,
    output logic                                           sfence_valid_o,
    output wk_sfence_t                                     sfence_o,
    output logic                                           tlb_replay_valid_o,
    output wk_rob_ptr_t                                    tlb_replay_ptr_o,
    // D-cache access
    output logic                                           lsu_dc_req_valid_o,
    output wk_dc_req_t                                     lsu_dc_req_o,
    input  logic                                           lsu_dc_req_gnt_i,
    output wk_paddr_t                                      lsu_dc_paddr_m2_o,
    output logic                                           lsu_dc_kill_m2_o,
    input  wk_dc_rsp_t                                     dc_lsu_rsp_m3_i,
    input  logic          [             63:0]              dc_lsu_rdata_m3_i,
    input  logic          [             63:0]              dc_lsu_fbdata_m3_i,
    // SQ: search, reads, writes
    input  wk_sq_ptr_t                                     sq_head_i,
    input  logic          [         SQ_N-1:0]              sq_addr_valid_i,
    input  logic          [         SQ_N-1:0]              sq_nomatch_i,
    input  logic          [         SQ_N-1:0]              sq_data_valid_i,
    input  logic          [         SQ_N-1:0][PADDR_W-1:3] sq_dw_i,
    input  logic          [         SQ_N-1:0][        7:0] sq_mask_i,
    output logic          [     SQ_IDX_W-1:0]              sq_fwd_idx_o,
    input  wk_xlen_t                                       sq_fwd_data_i,
    input  logic          [              2:0]              sq_fwd_off_i,
    output logic          [     SQ_IDX_W-1:0]              sq_rd_idx_o,
    input  wk_xlen_t                                       sq_rd_data_i,
    input  logic                                           sq_rd_data_valid_i,
    output logic                                           sq_m2_we_o,
    output logic          [     SQ_IDX_W-1:0]              sq_m2_idx_o,
    output wk_vaddr_t                                      sq_m2_vaddr_o,
    output logic          [      PADDR_W-1:0]              sq_m2_paddr_o,
    output logic          [              1:0]              sq_m2_size_o,
    output logic                                           sq_m2_nomatch_o,
    output logic                                           sq_m2_device_o,
    output logic                                           sq_m3_we_o,
    output logic          [     SQ_IDX_W-1:0]              sq_m3_idx_o,
    output wk_sq_line_e                                    sq_m3_line_o,
    output logic          [DCACHE_MSHR_W-1:0]              sq_m3_mshr_o,
    output logic                                           sq_m3_complete_o,
    // LQ: M3 write
    output logic                                           lq_m3_we_o,
    output logic          [     LQ_IDX_W-1:0]              lq_m3_idx_o,
    output logic                                           lq_m3_first_o,
    output wk_lq_state_e                                   lq_m3_state_o,
    output wk_lsu_wait_e                                   lq_m3_wait_kind_o,
    output wk_sq_ptr_t                                     lq_m3_wait_ptr_o,
    output logic          [DCACHE_MSHR_W-1:0]              lq_m3_mshr_o,
    output logic          [      PADDR_W-1:0]              lq_m3_paddr_o,
    output wk_vaddr_t                                      lq_m3_vaddr_o,
    output wk_xlen_t                                       lq_m3_data_o,
    output logic                                           lq_m3_exec_o,
    output logic                                           lq_m3_fwd_o,
    // Store-address search of the LQ by the store in M3
    output logic                                           st_srch_valid_o,
    output logic          [      PADDR_W-1:3]              st_srch_dw_o,
    output logic          [              7:0]              st_srch_mask_o,
    output wk_sq_ptr_t                                     st_srch_sq_ptr_o,
    // Atomic sequencer: capture of an LR, SC or AMO at M3
    output logic                                           at_cap_o,
    output wk_op_e                                         at_cap_op_o,
    output logic          [              1:0]              at_cap_size_o,
    output wk_vaddr_t                                      at_cap_vaddr_o,
    output logic          [      PADDR_W-1:0]              at_cap_paddr_o,
    output wk_rob_ptr_t                                    at_cap_rob_ptr_o,
    output wk_preg_t                                       at_cap_pdst_o,
    output logic                                           at_cap_rd_we_o,
    output logic          [     LQ_IDX_W-1:0]              at_cap_lq_idx_o,
    output wk_sq_ptr_t                                     at_cap_sq_ptr_o,
    output logic                                           at_cap_priv_o,
    // Issue-queue feedback and completion port 0
    output wk_wb_t                                         wb_o,
    output wk_load_spec_t                                  load_spec_o,
    output wk_complete_t                                   complete_o,
    output logic                                           busy_o
);

  // The resolved checkpoint's bit (cleared from every mask) and, on a mispredict, the bit that
  // kills.
  wk_br_mask_t br_clr;
  wk_br_mask_t br_kill;
  assign br_clr  = br_i.valid ? (wk_br_mask_t'(1) << br_i.br_tag) : '0;
  assign br_kill = br_i.mispredict ? br_clr : '0;

  // Fields of the pipeline op
  typedef struct packed {
    wk_op_e      op;
    logic [1:0]  size;
    logic        rd_we;
    logic        rd_fp;
    wk_preg_t    pdst;
    wk_br_mask_t br_mask;
    wk_rob_ptr_t rob_ptr;
    wk_lq_ptr_t  lq_ptr;
    wk_sq_ptr_t  sq_ptr;
    logic        lwait;    // load-wait prediction: wait for older unknown store addresses
  } pipe_uop_t;

  typedef enum logic [2:0] {
    D_NONE   = 3'd0,
    D_A      = 3'd1,  // the pipeline op (issued op or LQ replay)
    D_DRAIN  = 3'd2,
    D_PROBE  = 3'd3,
    D_ATOMIC = 3'd4
  } d_owner_e;

  // ==========================================================================================
  // M1
  // ==========================================================================================
  wk_exec_uop_t iu;
  logic         isu_alive;
  logic         isu_ld;
  logic         isu_st;
  logic         isu_mem;
  wk_vaddr_t    isu_va;
  logic         lq_ok;
  logic         pr_ok;
  logic         at_ok;
  d_owner_e     d_sel;
  logic         d_a_lq;  // the cache access goes to an LQ replay
  logic         gnt;
  logic         priv;

  assign iu = isu_lsu_req_i.uop;
  assign isu_alive = isu_lsu_req_i.valid && !op_killed(iu.br_mask, br_kill, flush_i.valid);
  assign isu_ld = (iu.op == OP_LOAD) || (iu.op == OP_LOADU);
  assign isu_st = (iu.op == OP_STORE);
  assign isu_mem = isu_alive && (isu_ld || isu_st);
  assign isu_va = isu_lsu_req_i.rs1 + {{32{iu.imm[31]}}, iu.imm};
  assign m1_load_o = isu_alive && isu_ld && iu.rd_we;
  assign lq_ok = lq_rp_valid_i && !op_killed(lq_rp_br_mask_i, br_kill, flush_i.valid);
  assign pr_ok = sq_pr_valid_i && !op_killed(sq_pr_br_mask_i, br_kill, flush_i.valid);
  assign at_ok = at_req_valid_i && !flush_i.valid;
  assign priv = (csr_state_i.ld_st_priv != PRIV_U);

  always_comb begin
    d_sel  = D_NONE;
    d_a_lq = 1'b0;
    if (sq_full_i && dr_valid_i) d_sel = D_DRAIN;
    else if (isu_mem) d_sel = D_A;
    else if (isu_alive) begin
      // An issued LR, SC, AMO or sfence.vma needs no cache access but writes the LQ or SQ at
      // M3; a probe replay would share the SQ M3 write port with it, so none is chosen.
      if (at_ok) d_sel = D_ATOMIC;
      else if (dr_valid_i) d_sel = D_DRAIN;
    end else begin
      if (at_ok) d_sel = D_ATOMIC;
      else if (dr_valid_i) d_sel = D_DRAIN;
      else if (lq_ok) begin
        d_sel  = D_A;
        d_a_lq = 1'b1;
      end else if (pr_ok) d_sel = D_PROBE;
    end
  end

  always_comb begin
    lsu_dc_req_o = '0;
    lsu_dc_req_o.priv = priv;
    case (d_sel)
      D_A: begin
        if (d_a_lq) begin
          lsu_dc_req_o.kind = DC_LOAD;
          lsu_dc_req_o.vidx = lq_rp_vaddr_i[DC_VIDX_W-1:0];
          lsu_dc_req_o.size = lq_rp_size_i;
        end else begin
          lsu_dc_req_o.kind = isu_st ? DC_STPROBE : DC_LOAD;
          lsu_dc_req_o.vidx = isu_va[DC_VIDX_W-1:0];
          lsu_dc_req_o.size = iu.mem_size;
        end
      end
      D_DRAIN: begin
        lsu_dc_req_o.kind = DC_STWRITE;
        lsu_dc_req_o.vidx = dr_vidx_i;
        lsu_dc_req_o.size = dr_size_i;
        lsu_dc_req_o.be = dr_be_i;
        lsu_dc_req_o.wdata = dr_wdata_i;
        lsu_dc_req_o.sq_idx = dr_idx_i;
      end
      D_PROBE: begin
        lsu_dc_req_o.kind = DC_STPROBE;
        lsu_dc_req_o.vidx = sq_pr_vidx_i;
      end
      D_ATOMIC: lsu_dc_req_o = at_req_i;
      default:  ;
    endcase
  end

  assign lsu_dc_req_valid_o = (d_sel != D_NONE);
  assign gnt = lsu_dc_req_valid_o && lsu_dc_req_gnt_i;
  assign lq_rp_take_o = gnt && d_a_lq;
  assign sq_pr_take_o = gnt && (d_sel == D_PROBE);
  assign dr_take_o = gnt && (d_sel == D_DRAIN);
  assign at_take_o = gnt && (d_sel == D_ATOMIC);

  // The LQ entry whose predictor bit the pipeline op takes (an issued non-load ignores it)
  assign m1_lq_idx_o = isu_alive ? iu.lq_ptr.idx : lq_rp_idx_i;

  // sfence.vma operands to the MMU: rs1 (VA), rs2 (ASID) and the x0 flags of the decoder
  assign sfence_valid_o = isu_alive && (iu.op == OP_SFENCE);
  always_comb begin
    sfence_o.all_va   = iu.imm[0];
    sfence_o.all_asid = iu.imm[1];
    sfence_o.vpn      = isu_lsu_req_i.rs1[SV39_VA_W-1:PAGE_OFF_W];
    sfence_o.asid     = isu_lsu_req_i.rs2[ASID_W-1:0];
  end

  // Pipeline op of M1
  logic      a_valid_m1;
  logic      a_first_m1;
  pipe_uop_t a_uop_m1;
  wk_vaddr_t a_va_m1;

  assign a_valid_m1 = isu_alive || lq_rp_take_o;
  assign a_first_m1 = isu_alive;

  always_comb begin
    if (isu_alive) begin
      a_uop_m1.op = iu.op;
      a_uop_m1.size = iu.mem_size;
      a_uop_m1.rd_we = iu.rd_we;
      a_uop_m1.rd_fp = iu.rd_fp;
      a_uop_m1.pdst = iu.pdst;
      a_uop_m1.br_mask = (iu.br_mask & ~br_clr);
      a_uop_m1.rob_ptr = iu.rob_ptr;
      a_uop_m1.lq_ptr = iu.lq_ptr;
      a_uop_m1.sq_ptr = iu.sq_ptr;
      a_uop_m1.lwait = m1_lwait_i;
      a_va_m1 = isu_va;
    end else begin
      a_uop_m1.op = lq_rp_zext_i ? OP_LOADU : OP_LOAD;
      a_uop_m1.size = lq_rp_size_i;
      a_uop_m1.rd_we = lq_rp_we_i;
      a_uop_m1.rd_fp = lq_rp_fp_i;
      a_uop_m1.pdst = lq_rp_pdst_i;
      a_uop_m1.br_mask = (lq_rp_br_mask_i & ~br_clr);
      a_uop_m1.rob_ptr = lq_rp_rob_ptr_i;
      a_uop_m1.lq_ptr = '{wrap: 1'b0, idx: lq_rp_idx_i};
      a_uop_m1.sq_ptr = lq_rp_sq_ptr_i;
      a_uop_m1.lwait = m1_lwait_i;
      a_va_m1 = lq_rp_vaddr_i;
    end
  end

  // ==========================================================================================
  // M2
  // ==========================================================================================
  logic                       m2a_valid_q;
  logic                       m2a_first_q;
  logic                       m2a_has_dc_q;
  logic                       m2a_bus_lost_q;
  pipe_uop_t                  m2a_uop_q;
  wk_vaddr_t                  m2a_va_q;
  logic        [ PADDR_W-1:0] m2a_pa_q;  // LQ replay: the stored address
  d_owner_e                   m2d_owner_q;
  logic        [SQ_IDX_W-1:0] m2d_idx_q;
  logic        [ PADDR_W-1:0] m2d_pa_q;
  wk_br_mask_t                m2d_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m2a_valid_q <= 1'b0;
      m2d_owner_q <= D_NONE;
    end else begin
      m2a_valid_q <= a_valid_m1;
      m2d_owner_q <= gnt ? d_sel : D_NONE;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_m1) begin
      m2a_first_q <= a_first_m1;
      m2a_has_dc_q <= gnt && (d_sel == D_A);
      m2a_bus_lost_q <= late_claim_i;
      m2a_uop_q <= a_uop_m1;
      m2a_va_q <= a_va_m1;
      m2a_pa_q <= lq_rp_paddr_i;
    end
    if (gnt) begin
      m2d_idx_q <= (d_sel == D_DRAIN) ? dr_idx_i : sq_pr_idx_i;
      m2d_pa_q <= (d_sel == D_DRAIN) ? dr_paddr_i : (d_sel == D_PROBE) ? sq_pr_paddr_i : at_paddr_i;
      m2d_mask_q <= (d_sel == D_PROBE) ? (sq_pr_br_mask_i & ~br_clr) : '0;
    end
  end

  // M2 checks
  wk_paddr_t                   tlb_pa;
  logic                        tlb_fault;
  logic                        tlb_page_fault;
  logic                        tlb_miss;
  logic                        tlb_priv;
  logic                        a_replay;  // DTLB miss: no access, replay from the ROB
  logic          [PADDR_W-1:0] a_pa_m2;
  logic                        a_kill_m2;
  logic                        a_misaligned;
  logic                        a_device;
  logic                        a_is_ld;
  logic                        a_is_st;
  logic                        a_is_atomic;
  logic                        a_ld_class;  // exceptions of the load kind (loads, LR)
  logic                        a_exc;
  wk_exc_cause_e               a_cause;

  wk_lsu_dtlb u_dtlb (
      .valid_i(m2a_valid_q && m2a_first_q && (a_is_ld || a_is_st || a_is_atomic) && !a_misaligned),
      .vaddr_i(m2a_va_q),
      .store_i(!a_ld_class),
      .size_i(m2a_uop_q.size),
      .csr_state_i(csr_state_i),
      .lsu_mmu_dtlb_req_o(lsu_mmu_dtlb_req_o),
      .mmu_lsu_dtlb_rsp_i(mmu_lsu_dtlb_rsp_i),
      .paddr_o(tlb_pa),
      .miss_o(tlb_miss),
      .page_fault_o(tlb_page_fault),
      .fault_o(tlb_fault),
      .priv_o(tlb_priv)
  );

  // The M2 op is the oldest in the ROB: only then may its walk set D (never speculatively).
  assign dtlb_oldest_o = rob_head_valid_i && (m2a_uop_q.rob_ptr == rob_head_i);
  assign a_pa_m2 = m2a_first_q ? tlb_pa : m2a_pa_q;
  assign a_kill_m2 = op_killed(m2a_uop_q.br_mask, br_kill, flush_i.valid);
  assign a_is_ld = (m2a_uop_q.op == OP_LOAD) || (m2a_uop_q.op == OP_LOADU);
  assign a_is_st = (m2a_uop_q.op == OP_STORE);
  assign a_is_atomic = (m2a_uop_q.op == OP_LR) || (m2a_uop_q.op == OP_SC) || is_amo_op(
      m2a_uop_q.op
  );
  assign a_ld_class = a_is_ld || (m2a_uop_q.op == OP_LR);
  assign a_misaligned = |(m2a_va_q[2:0] & ((3'(1) << m2a_uop_q.size) - 3'(1)));
  // A DTLB miss has no physical address: it is neither device nor cacheable.
  assign a_device = !pma_cacheable(a_pa_m2) && !a_replay;
  assign a_replay = m2a_first_q && (a_is_ld || a_is_st || a_is_atomic) && !a_misaligned && tlb_miss;

  always_comb begin
    a_exc   = 1'b0;
    a_cause = a_ld_class ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
    if (m2a_first_q && (a_is_ld || a_is_st || a_is_atomic)) begin
      if (a_misaligned) begin
        a_exc   = 1'b1;
        a_cause = a_ld_class ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED;
      end else if (tlb_page_fault) begin
        a_exc   = 1'b1;
        a_cause = a_ld_class ? EXC_LOAD_PAGE : EXC_STORE_PAGE;
      end else if (tlb_fault || (a_is_atomic && a_device)) begin
        a_exc   = 1'b1;
        a_cause = a_ld_class ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
      end
    end
  end

  // Cache access in M2: its physical address, killed with its op, or when the op needs none
  assign lsu_dc_paddr_m2_o = (m2d_owner_q == D_A) ? a_pa_m2 : m2d_pa_q;
  assign lsu_dc_kill_m2_o = ((m2d_owner_q == D_A) && (a_kill_m2 || a_exc || a_device || a_replay))
      || ((m2d_owner_q == D_PROBE) && op_killed(
      m2d_mask_q, br_kill, flush_i.valid
  )) || ((m2d_owner_q == D_ATOMIC) && flush_i.valid);

  // SQ search of a load
  wk_srch_t srch;

  wk_lsu_sq_search #(
      .ENTRIES(SQ_N)
  ) u_search (
      .ld_dw_i     (a_pa_m2[PADDR_W-1:3]),
      .ld_mask_i   (byte_mask(a_pa_m2[2:0], m2a_uop_q.size)),
      .ld_sq_ptr_i (m2a_uop_q.sq_ptr),
      .ld_wait_i   (m2a_uop_q.lwait),
      .sq_head_i   (sq_head_i),
      .addr_valid_i(sq_addr_valid_i),
      .nomatch_i   (sq_nomatch_i),
      .data_valid_i(sq_data_valid_i),
      .dw_i        (sq_dw_i),
      .mask_i      (sq_mask_i),
      .result_o    (srch)
  );

  // Address write of a store, SC or AMO
  assign sq_m2_we_o = m2a_valid_q && m2a_first_q && !a_kill_m2
      && (a_is_st || (m2a_uop_q.op == OP_SC) || is_amo_op(
      m2a_uop_q.op
  ));
  assign sq_m2_idx_o = m2a_uop_q.sq_ptr.idx;
  assign sq_m2_vaddr_o = m2a_va_q;
  assign sq_m2_paddr_o = a_pa_m2;
  assign sq_m2_size_o = m2a_uop_q.size;
  assign sq_m2_nomatch_o = a_exc || a_replay || a_is_atomic;
  assign sq_m2_device_o = a_device;

  logic unused_tlb_priv;
  assign unused_tlb_priv = tlb_priv;

  // ==========================================================================================
  // M3
  // ==========================================================================================
  logic                         m3a_valid_q;
  logic                         m3a_first_q;
  logic                         m3a_has_dc_q;
  logic                         m3a_bus_lost_q;
  pipe_uop_t                    m3a_uop_q;
  wk_vaddr_t                    m3a_va_q;
  logic          [ PADDR_W-1:0] m3a_pa_q;
  logic                         m3a_exc_q;
  logic                         m3a_replay_q;
  wk_exc_cause_e                m3a_cause_q;
  logic                         m3a_device_q;
  wk_srch_t                     m3a_srch_q;
  d_owner_e                     m3d_owner_q;
  logic          [SQ_IDX_W-1:0] m3d_idx_q;
  wk_br_mask_t                  m3d_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m3a_valid_q <= 1'b0;
      m3d_owner_q <= D_NONE;
    end else begin
      m3a_valid_q <= m2a_valid_q && !a_kill_m2;
      m3d_owner_q <= lsu_dc_kill_m2_o ? D_NONE : m2d_owner_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m2a_valid_q) begin
      m3a_first_q <= m2a_first_q;
      m3a_has_dc_q <= m2a_has_dc_q && !lsu_dc_kill_m2_o;
      m3a_bus_lost_q <= m2a_bus_lost_q;
      m3a_uop_q <= m2a_uop_q;
      m3a_uop_q.br_mask <= (m2a_uop_q.br_mask & ~br_clr);
      m3a_va_q <= m2a_va_q;
      m3a_pa_q <= a_pa_m2;
      m3a_exc_q <= a_exc;
      m3a_replay_q <= a_replay;
      m3a_cause_q <= a_cause;
      m3a_device_q <= a_device;
      m3a_srch_q <= srch;
    end
    if (m2d_owner_q != D_NONE) begin
      m3d_idx_q  <= m2d_idx_q;
      m3d_mask_q <= (m2d_mask_q & ~br_clr);
    end
  end

  // Response routing
  logic     a_dc;
  logic     m3a_alive;
  logic     m3a_is_ld;
  logic     m3a_is_st;
  logic     m3a_is_atomic;
  wk_xlen_t fwd_dw;
  wk_xlen_t hit_dw;
  wk_xlen_t ld_value;
  logic     probe_alive;

  assign a_dc = m3a_has_dc_q && (m3d_owner_q == D_A) && dc_lsu_rsp_m3_i.valid;
  assign m3a_alive = m3a_valid_q && !op_killed(m3a_uop_q.br_mask, br_kill, flush_i.valid);
  assign m3a_is_ld = (m3a_uop_q.op == OP_LOAD) || (m3a_uop_q.op == OP_LOADU);
  assign m3a_is_st = (m3a_uop_q.op == OP_STORE);
  assign m3a_is_atomic = (m3a_uop_q.op == OP_LR) || (m3a_uop_q.op == OP_SC) || is_amo_op(
      m3a_uop_q.op
  );

  assign dr_rsp_o = (m3d_owner_q == D_DRAIN) && dc_lsu_rsp_m3_i.valid;
  assign dr_inflight_o = (m2d_owner_q == D_DRAIN) || (m3d_owner_q == D_DRAIN);
  assign dr_rsp_idx_o = m3d_idx_q;
  assign at_rsp_o = (m3d_owner_q == D_ATOMIC) && dc_lsu_rsp_m3_i.valid;
  assign probe_alive = (m3d_owner_q == D_PROBE) && dc_lsu_rsp_m3_i.valid && !op_killed(
      m3d_mask_q, br_kill, flush_i.valid
  );

  // Forwarded double word: the store's bytes moved to their lanes. The select was decided in M2.
  assign sq_fwd_idx_o = m3a_srch_q.ptr.idx;
  assign fwd_dw = sq_fwd_data_i << {sq_fwd_off_i, 3'b000};
  assign hit_dw = (m3a_srch_q.kind == SRCH_FWD) ? fwd_dw : dc_lsu_rdata_m3_i;
  assign ld_value = load_extract(
      hit_dw, m3a_pa_q[2:0], m3a_uop_q.size, m3a_uop_q.op == OP_LOADU, m3a_uop_q.rd_fp
  );

  // Store data for a store completing in M3
  assign sq_rd_idx_o = m3a_uop_q.sq_ptr.idx;

  // ---- Outcome
  logic          w_load;  // value on bus 3 at W
  logic          w_cpl;  // completion on port 0 at W
  logic          w_exc;
  wk_exc_cause_e w_cause;
  logic          w_mem_we;
  wk_xlen_t      w_wdata;
  wk_xlen_t      w_data;

  always_comb begin
    w_load = 1'b0;
    w_cpl = 1'b0;
    w_exc = 1'b0;
    w_cause = m3a_cause_q;
    w_mem_we = 1'b0;
    w_wdata = '0;
    w_data = ld_value;
    lq_m3_we_o = 1'b0;
    lq_m3_state_o = LQ_REPLAY;
    lq_m3_data_o = hit_dw;
    lq_m3_exec_o = 1'b0;
    lq_m3_fwd_o = 1'b0;
    sq_m3_we_o = 1'b0;
    sq_m3_line_o = SL_RETRY;
    sq_m3_complete_o = 1'b0;
    at_cap_o = 1'b0;

    if (m3a_alive && m3a_is_ld) begin
      lq_m3_we_o = 1'b1;
      if (m3a_exc_q) begin
        w_cpl = 1'b1;
        w_exc = 1'b1;
        lq_m3_state_o = LQ_DONE;
      end else if (m3a_replay_q) begin
        // DTLB miss: the op stays incomplete and the W stage asks the ROB for a replay.
        lq_m3_state_o = LQ_DONE;
      end else if (m3a_device_q) begin
        lq_m3_state_o = LQ_DEV_WAIT;
      end else if (m3a_srch_q.kind == SRCH_WAIT) begin
        lq_m3_state_o = LQ_WAIT_ST;
      end else if (m3a_srch_q.kind == SRCH_FWD || (a_dc && dc_lsu_rsp_m3_i.outcome == DC_HIT)) begin
        lq_m3_exec_o = 1'b1;
        lq_m3_fwd_o  = (m3a_srch_q.kind == SRCH_FWD);
        if (m3a_first_q && !m3a_bus_lost_q) begin
          w_load = m3a_uop_q.rd_we;
          w_cpl = 1'b1;
          lq_m3_state_o = LQ_DONE;
        end else begin
          lq_m3_state_o = LQ_DATA;
        end
      end else if (!a_dc) begin
        lq_m3_state_o = LQ_REPLAY;
      end else begin
        case (dc_lsu_rsp_m3_i.outcome)
          DC_FILLBUF: begin
            lq_m3_state_o = LQ_DATA;
            lq_m3_data_o  = dc_lsu_fbdata_m3_i;
            lq_m3_exec_o  = 1'b1;
          end
          DC_MISS: begin
            lq_m3_state_o = LQ_WAIT_FILL;
            lq_m3_exec_o  = 1'b1;
          end
          DC_FULL: lq_m3_state_o = LQ_WAIT_MSHR;
          DC_FAULT: begin
            w_cpl = 1'b1;
            w_exc = 1'b1;
            w_cause = EXC_LOAD_ACCESS;
            lq_m3_state_o = LQ_DONE;
          end
          default: lq_m3_state_o = LQ_REPLAY;
        endcase
      end
    end

    if (m3a_alive && m3a_first_q && m3a_is_st) begin
      sq_m3_we_o = 1'b1;
      w_mem_we = 1'b1;
      w_wdata = size_mask(sq_rd_data_i, m3a_uop_q.size);
      if (m3a_exc_q) begin
        w_cpl = 1'b1;
        w_exc = 1'b1;
        w_mem_we = 1'b0;
        sq_m3_line_o = SL_OK;
        sq_m3_complete_o = 1'b1;
      end else if (m3a_replay_q) begin
        w_mem_we = 1'b0;
        sq_m3_line_o = SL_OK;
        sq_m3_complete_o = 1'b1;
      end else if (m3a_device_q) begin
        sq_m3_line_o = SL_OK;
      end else if (!a_dc) begin
        sq_m3_line_o = SL_RETRY;
      end else begin
        case (dc_lsu_rsp_m3_i.outcome)
          DC_HIT: begin
            sq_m3_line_o = SL_OK;
            if (sq_rd_data_valid_i) begin
              w_cpl = 1'b1;
              sq_m3_complete_o = 1'b1;
            end
          end
          DC_MISS: sq_m3_line_o = SL_WAIT;
          DC_FULL: sq_m3_line_o = SL_WAIT_AVAIL;
          default: sq_m3_line_o = SL_RETRY;
        endcase
      end
    end

    if (m3a_alive && m3a_first_q && m3a_is_atomic) begin
      if (m3a_uop_q.op == OP_LR) begin
        lq_m3_we_o = 1'b1;
        lq_m3_state_o = (m3a_exc_q || m3a_replay_q) ? LQ_DONE : LQ_ATOM;
      end else begin
        sq_m3_we_o = 1'b1;
        sq_m3_line_o = SL_OK;
        sq_m3_complete_o = m3a_exc_q || m3a_replay_q;
      end
      if (m3a_exc_q) begin
        w_cpl = 1'b1;
        w_exc = 1'b1;
      end else if (!m3a_replay_q) begin
        at_cap_o = 1'b1;
      end
    end

    if (m3a_alive && m3a_first_q && (m3a_uop_q.op == OP_SFENCE)) w_cpl = 1'b1;

    // A probe replay shares the SQ M3 write port: it never meets a first-pass store, SC or AMO
    // in M3 (an issued op in M1 excludes a probe replay there).
    if (probe_alive) begin
      sq_m3_we_o = 1'b1;
      sq_m3_complete_o = 1'b0;
      case (dc_lsu_rsp_m3_i.outcome)
        DC_HIT:  sq_m3_line_o = SL_OK;
        DC_MISS: sq_m3_line_o = SL_WAIT;
        DC_FULL: sq_m3_line_o = SL_WAIT_AVAIL;
        default: sq_m3_line_o = SL_RETRY;
      endcase
    end
  end

  assign lq_m3_idx_o = m3a_uop_q.lq_ptr.idx;
  assign lq_m3_first_o = m3a_first_q;
  assign lq_m3_wait_kind_o = m3a_srch_q.wait_kind;
  assign lq_m3_wait_ptr_o = m3a_srch_q.ptr;
  assign lq_m3_mshr_o = dc_lsu_rsp_m3_i.mshr;
  assign lq_m3_paddr_o = m3a_pa_q;
  assign lq_m3_vaddr_o = m3a_va_q;

  assign sq_m3_idx_o = probe_alive ? m3d_idx_q : m3a_uop_q.sq_ptr.idx;

  // Store-address search: a first-pass store that survived M2 without an exception, in its M3
  // cycle (its address was written into the SQ at the end of M2). A kill in this cycle stops
  // it (late term).
  assign st_srch_valid_o = m3a_alive && m3a_first_q && m3a_is_st && !m3a_exc_q;
  assign st_srch_dw_o = m3a_pa_q[PADDR_W-1:3];
  assign st_srch_mask_o = byte_mask(m3a_pa_q[2:0], m3a_uop_q.size);
  assign st_srch_sq_ptr_o = m3a_uop_q.sq_ptr;
  assign sq_m3_mshr_o = dc_lsu_rsp_m3_i.mshr;

  assign at_cap_op_o = m3a_uop_q.op;
  assign at_cap_size_o = m3a_uop_q.size;
  assign at_cap_vaddr_o = m3a_va_q;
  assign at_cap_paddr_o = m3a_pa_q;
  assign at_cap_rob_ptr_o = m3a_uop_q.rob_ptr;
  assign at_cap_pdst_o = m3a_uop_q.pdst;
  assign at_cap_rd_we_o = m3a_uop_q.rd_we;
  assign at_cap_lq_idx_o = m3a_uop_q.lq_ptr.idx;
  assign at_cap_sq_ptr_o = m3a_uop_q.sq_ptr;
  assign at_cap_priv_o = priv;

  // Load speculation: every issued load with a destination that reached M3
  assign load_spec_o.valid = m3a_valid_q && m3a_first_q && m3a_is_ld && m3a_uop_q.rd_we;
  assign load_spec_o.hit = w_load;
  assign load_spec_o.fp = m3a_uop_q.rd_fp;
  assign load_spec_o.pdst = m3a_uop_q.pdst;

  // ==========================================================================================
  // W
  // ==========================================================================================
  logic         w_load_q;
  logic         w_cpl_q;
  wk_br_mask_t  w_mask_q;
  wk_wb_t       wb_q;
  wk_complete_t cpl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_load_q <= 1'b0;
      w_cpl_q  <= 1'b0;
    end else begin
      w_load_q <= w_load && m3a_alive;
      w_cpl_q  <= w_cpl && m3a_alive;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m3a_alive && (w_load || w_cpl)) begin
      w_mask_q <= (m3a_uop_q.br_mask & ~br_clr);
      wb_q.valid <= 1'b1;
      wb_q.fp <= m3a_uop_q.rd_fp;
      wb_q.pdst <= m3a_uop_q.pdst;
      wb_q.data <= w_data;
      cpl_q.valid <= 1'b1;
      cpl_q.rob_ptr <= m3a_uop_q.rob_ptr;
      cpl_q.exc_valid <= w_exc;
      cpl_q.exc_cause <= w_cause;
      cpl_q.tval <= m3a_va_q;
      cpl_q.data <= (m3a_is_ld && !w_exc) ? w_data : '0;
      cpl_q.mem_valid <= (m3a_uop_q.op != OP_SFENCE);
      cpl_q.mem_we <= w_mem_we;
      cpl_q.mem_addr <= m3a_va_q;
      cpl_q.mem_wdata <= w_wdata;
      cpl_q.fflags <= '0;
    end
  end

  logic w_killed;
  assign w_killed = op_killed(w_mask_q, br_kill, flush_i.valid);

  // Replay request of a DTLB miss, registered like a completion and killed with its op
  logic        w_replay_q;
  wk_rob_ptr_t w_replay_ptr_q;
  wk_br_mask_t w_replay_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_replay_q <= 1'b0;
    end else begin
      w_replay_q <= m3a_alive && m3a_first_q && m3a_replay_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m3a_alive && m3a_replay_q) begin
      w_replay_ptr_q  <= m3a_uop_q.rob_ptr;
      w_replay_mask_q <= (m3a_uop_q.br_mask & ~br_clr);
    end
  end

  assign tlb_replay_valid_o = w_replay_q && !op_killed(w_replay_mask_q, br_kill, flush_i.valid);
  assign tlb_replay_ptr_o   = w_replay_ptr_q;

  always_comb begin
    wb_o = wb_q;
    wb_o.valid = w_load_q && !w_killed;
    complete_o = cpl_q;
    complete_o.valid = w_cpl_q && !w_killed;
  end

  assign busy_o = m2a_valid_q || m3a_valid_q || (m2d_owner_q != D_NONE)
      || (m3d_owner_q != D_NONE) || w_load_q || w_cpl_q || w_replay_q;

  logic unused_rs;
  assign unused_rs = ^{isu_lsu_req_i.rs2, isu_lsu_req_i.rs3, iu.fu, iu.word, iu.mem_aq,
                       iu.mem_rl, iu.csr_imm, iu.csr_write, iu.fcvt_unsigned, iu.fp_dbl, iu.rm,
                       iu.rs2_used, iu.br_alloc, iu.br_tag, iu.ftq_idx, iu.pc_off, iu.is_rvc,
                       iu.pred_taken, iu.br_type, m3a_uop_q.lq_ptr.wrap, m3a_uop_q.lwait};

endmodule
