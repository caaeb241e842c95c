// wk_csr: the CSR file of the M, S and U modes (doc/registers.rst lists every register):
// the access path and the wiring of its register modules (wk_csr_status, wk_csr_regs,
// wk_csr_buserr, wk_csr_counters, wk_csr_pmp, wk_csr_irq, wk_csr_debug). Access:
// exu_csr_req_i from ALU0 in EX1; csr_exu_rsp_o (read value and legality) is combinational
// from it. A legal write is
// computed at once and held with its address; it is applied with the WARL rules when the
// commit unit reports the op's commit (rob_csr_cmt_i, one cycle after the commit) and dropped
// by a flush. Traps (rob_csr_trap_i): the vector is combinational from the request
// (csr_rob_trap_pc_o) and the state is updated at the end of the cycle; mret, sret and dret
// likewise from rob_csr_cmt_i, a debug-mode entry from rob_csr_dbg_i. The interrupt request
// and wake are registered in wk_csr_irq, the halt requests in wk_csr_debug.
// csr_state_o and the other outputs come from flops.
module wk_csr
  import wk_pkg::*;
  import wk_rob_pkg::*;
  import wk_csr_pkg::*;
#(
    parameter bit FPU_PRESENT = 1'b0,
    parameter int unsigned PMP_ENTRIES = wk_cfg_pkg::PMP_REGIONS,
    parameter int unsigned HPM_N = HPM_COUNTERS,
    parameter logic [63:0] MARCHID = 64'd0,
    parameter logic [63:0] MIMPID = 64'd0
) (
    input logic clk_i,
    input logic clk_irq_i,  // free-running: interrupt synchronizers
    input logic rst_ni,
    // Hart
    input logic [63:0] hart_id_i,
    input logic [63:0] time_i,
    // Interrupt lines, asynchronous
    input logic irq_m_ext_i,
    input logic irq_s_ext_i,
    input logic irq_m_timer_i,
    input logic irq_m_soft_i,
    // Debug Module hart control: levels from flops on the core clock
    input logic dm_core_haltreq_i,
    input logic dm_core_resethaltreq_i,
    // Access from ALU0
    input wk_csr_req_t exu_csr_req_i,
    output wk_csr_rsp_t csr_exu_rsp_o,
    // Commit unit
    input wk_rob_trap_t rob_csr_trap_i,
    input wk_rob_csr_cmt_t rob_csr_cmt_i,
    input wk_rob_dbg_t rob_csr_dbg_i,  // debug-mode entry (TRAP state)
    input logic flush_i,
    output wk_csr_rob_t csr_rob_o,
    output wk_vaddr_t csr_rob_trap_pc_o,  // vector of rob_csr_trap_i, combinational
    // Performance events
    input wk_events_t evt_csr_events_i,
    input wk_evt_count_t evt_csr_occ_i,  // busy read MSHRs (EVT_DC_MSHR_OCC)
    // Write-back errors from the bus interface
    input logic biu_csr_buserr_valid_i,
    input logic [1:0] biu_csr_buserr_resp_i,
    input logic [AXI_ID_W-1:0] biu_csr_buserr_id_i,
    input wk_paddr_t biu_csr_buserr_addr_i,
    // Committed store dropped at its drain after a refill error (load-store unit)
    input logic lsu_csr_buserr_valid_i,
    input wk_paddr_t lsu_csr_buserr_addr_i,
    output logic bus_error_irq_o,
    // State to the units
    output wk_csr_state_t csr_state_o,
    output wk_pmp_cfg_t [PMP_ENTRIES-1:0] csr_mmu_pmp_cfg_o,
    output wk_pmp_addr_t [PMP_ENTRIES-1:0] csr_mmu_pmp_addr_o,
    output logic csr_mmu_adue_o,  // menvcfg.ADUE: the walkers set A and D (Svadu)
    output logic csr_pmu_wake_o,
    output logic [3:0] csr_pmu_irq_en_o,  // mie {MEIE, SEIE, MTIE, MSIE}, for QACTIVE
    output logic csr_stoptime_o,  // debug mode with dcsr.stoptime, from a flop
    // Trigger settings to decode and the LSU (wk_dbg_trig)
    output wk_dbg_pkg::wk_trig_cfgs_t csr_trig_cfg_o
);

  // ---------------------------------------------------------------------------------------
  // State of the register modules (flop outputs)
  // ---------------------------------------------------------------------------------------
  wk_priv_e                   priv_q;
  wk_mstatus_t                mst_q;
  wk_xlen_t                   medeleg_q;
  logic        [        11:0] mideleg_q;
  logic        [        11:0] mie_q;
  logic                       ssip_q;
  logic                       stip_q;
  logic                       seip_sw_q;
  wk_xlen_t                   mtvec_q;  // bit 1 always zero
  wk_xlen_t                   stvec_q;
  wk_xlen_t                   mepc_q;  // bit 0 always zero
  wk_xlen_t                   sepc_q;
  logic                       satp_sv39_q;
  logic        [        15:0] satp_asid_q;
  logic        [        43:0] satp_ppn_q;
  logic                       menvcfg_adue_q;
  logic        [        31:0] mcounteren_q;
  logic        [        31:0] scounteren_q;
  logic        [WKCTRL_W-1:0] wkctrl_q;
  logic        [         2:0] frm_q;
  logic                       buserr_irq;  // a recorded or deferred bus error (flop)

  // Held write of the CSR op in the ROB
  logic                       hw_valid_q;
  logic        [        11:0] hw_addr_q;
  wk_xlen_t                   hw_data_q;
  logic                       hw_capture;
  logic                       wr_en;

  // Read port of every register module
  logic        [        11:0] rd_addr;
  logic                       req_write;
  logic                       status_hit;
  wk_xlen_t                   status_data;
  logic                       regs_hit;
  wk_xlen_t                   regs_data;
  logic                       buserr_hit;
  wk_xlen_t                   buserr_data;
  logic                       cnt_hit;
  wk_xlen_t                   cnt_data;
  logic                       pmp_hit;
  wk_xlen_t                   pmp_data;
  logic                       trig_hit;
  wk_xlen_t                   trig_data;

  assign rd_addr   = exu_csr_req_i.addr;
  assign req_write = exu_csr_req_i.valid && exu_csr_req_i.write;

  // ---------------------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------------------
  logic [11:0] mip;
  logic        irq_valid;
  logic [ 4:0] irq_code;
  logic        wake;

  wk_csr_irq u_irq (
      .clk_i        (clk_i),
      .clk_irq_i    (clk_irq_i),
      .rst_ni       (rst_ni),
      .irq_m_ext_i  (irq_m_ext_i),
      .irq_s_ext_i  (irq_s_ext_i),
      .irq_m_timer_i(irq_m_timer_i),
      .irq_m_soft_i (irq_m_soft_i),
      .priv_i       (priv_q),
      .mstatus_mie_i(mst_q.mie),
      .mstatus_sie_i(mst_q.sie),
      .mie_i        (mie_q),
      .mideleg_i    (mideleg_q),
      .ssip_i       (ssip_q),
      .stip_i       (stip_q),
      .seip_sw_i    (seip_sw_q),
      .mip_o        (mip),
      .irq_valid_o  (irq_valid),
      .irq_code_o   (irq_code),
      .wake_o       (wake),
      .wake_comb_o  (csr_pmu_wake_o)
  );

  // Debug-mode state and read port (wk_csr_debug, below)
  logic          dbg_hit;
  wk_xlen_t      dbg_data;
  logic          debug_mode_q;
  logic          haltreq_q;
  logic          resethalt_q;
  wk_dbg_cause_e resethalt_cause;
  logic          dcsr_step_q;
  logic          dcsr_ebreak;
  logic          dcsr_mprven_q;
  logic          stop_cnt;
  wk_priv_e      dcsr_prv_q;
  wk_vaddr_t     dpc_q;

  // ---------------------------------------------------------------------------------------
  // Privilege, mstatus, trap entry, mret and sret
  // ---------------------------------------------------------------------------------------
  wk_csr_status #(
      .FPU_PRESENT(FPU_PRESENT)
  ) u_status (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(wr_en),
      .wr_addr_i (hw_addr_q),
      .wr_data_i (hw_data_q),
      .trap_i    (rob_csr_trap_i),
      .mret_i    (rob_csr_cmt_i.mret),
      .sret_i    (rob_csr_cmt_i.sret),
      .dret_i    (rob_csr_cmt_i.dret),
      .dcsr_prv_i(dcsr_prv_q),
      .halt_i    (rob_csr_dbg_i.enter),
      .fp_dirty_i(rob_csr_cmt_i.fp_dirty),
      .medeleg_i (medeleg_q),
      .mideleg_i (mideleg_q),
      .mtvec_i   (mtvec_q),
      .stvec_i   (stvec_q),
      .rd_addr_i (rd_addr),
      .rd_hit_o  (status_hit),
      .rd_data_o (status_data),
      .priv_o    (priv_q),
      .mstatus_o (mst_q),
      .mepc_o    (mepc_q),
      .sepc_o    (sepc_q),
      .trap_pc_o (csr_rob_trap_pc_o)
  );

  // ---------------------------------------------------------------------------------------
  // Delegation, enables, vectors, scratch, satp, envcfg, counter enables, wkctrl, FP CSRs
  // ---------------------------------------------------------------------------------------
  wk_csr_regs #(
      .FPU_PRESENT(FPU_PRESENT),
      .MARCHID    (MARCHID),
      .MIMPID     (MIMPID)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .hart_id_i     (hart_id_i),
      .time_i        (time_i),
      .wr_valid_i    (wr_en),
      .wr_addr_i     (hw_addr_q),
      .wr_data_i     (hw_data_q),
      .fflags_i      (rob_csr_cmt_i.fflags),
      .mip_i         (mip),
      .rd_addr_i     (rd_addr),
      .rd_hit_o      (regs_hit),
      .rd_data_o     (regs_data),
      .medeleg_o     (medeleg_q),
      .mideleg_o     (mideleg_q),
      .mie_o         (mie_q),
      .ssip_o        (ssip_q),
      .stip_o        (stip_q),
      .seip_sw_o     (seip_sw_q),
      .mtvec_o       (mtvec_q),
      .stvec_o       (stvec_q),
      .satp_sv39_o   (satp_sv39_q),
      .satp_asid_o   (satp_asid_q),
      .satp_ppn_o    (satp_ppn_q),
      .menvcfg_adue_o(menvcfg_adue_q),
      .mcounteren_o  (mcounteren_q),
      .scounteren_o  (scounteren_q),
      .wkctrl_o      (wkctrl_q),
      .frm_o         (frm_q)
  );

  // ---------------------------------------------------------------------------------------
  // Bus-error record, counters and PMP
  // ---------------------------------------------------------------------------------------
  // The record holds still from the EX1 read of a write of wkbuserr to the write.
  wk_csr_buserr u_buserr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_held_i  (hw_valid_q),
      .wr_valid_i (wr_en),
      .wr_addr_i  (hw_addr_q),
      .wr_data_i  (hw_data_q),
      .biu_valid_i(biu_csr_buserr_valid_i),
      .biu_resp_i (biu_csr_buserr_resp_i),
      .biu_id_i   (biu_csr_buserr_id_i),
      .biu_addr_i (biu_csr_buserr_addr_i),
      .lsu_valid_i(lsu_csr_buserr_valid_i),
      .lsu_addr_i (lsu_csr_buserr_addr_i),
      .rd_addr_i  (rd_addr),
      .rd_write_i (req_write),
      .rd_hit_o   (buserr_hit),
      .rd_data_o  (buserr_data),
      .pending_o  (buserr_irq)
  );

  assign bus_error_irq_o = buserr_irq;

  wk_csr_counters #(
      .HPM_N(HPM_N)
  ) u_counters (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .retired_i   (rob_csr_cmt_i.retired),
      .events_i    (evt_csr_events_i),
      .events_occ_i(evt_csr_occ_i),
      .stop_i      (stop_cnt),
      .wr_valid_i  (wr_en),
      .wr_addr_i   (hw_addr_q),
      .wr_data_i   (hw_data_q),
      .rd_addr_i   (rd_addr),
      .rd_hit_o    (cnt_hit),
      .rd_data_o   (cnt_data)
  );

  wk_csr_pmp #(
      .PMP_ENTRIES(PMP_ENTRIES)
  ) u_pmp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(wr_en),
      .wr_addr_i (hw_addr_q),
      .wr_data_i (hw_data_q),
      .rd_addr_i (rd_addr),
      .rd_hit_o  (pmp_hit),
      .rd_data_o (pmp_data),
      .cfg_o     (csr_mmu_pmp_cfg_o),
      .addr_o    (csr_mmu_pmp_addr_o)
  );

  // ---------------------------------------------------------------------------------------
  // Debug mode: dcsr, dpc, dscratch0/1, the halt requests, stoptime
  // ---------------------------------------------------------------------------------------
  wk_csr_debug u_debug (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .dm_core_haltreq_i     (dm_core_haltreq_i),
      .dm_core_resethaltreq_i(dm_core_resethaltreq_i),
      .wr_valid_i            (wr_en),
      .wr_addr_i             (hw_addr_q),
      .wr_data_i             (hw_data_q),
      .dbg_i                 (rob_csr_dbg_i),
      .dret_i                (rob_csr_cmt_i.dret),
      .priv_i                (priv_q),
      .rd_addr_i             (rd_addr),
      .rd_hit_o              (dbg_hit),
      .rd_data_o             (dbg_data),
      .debug_mode_o          (debug_mode_q),
      .haltreq_o             (haltreq_q),
      .resethalt_o           (resethalt_q),
      .resethalt_cause_o     (resethalt_cause),
      .step_o                (dcsr_step_q),
      .ebreak_o              (dcsr_ebreak),
      .mprven_o              (dcsr_mprven_q),
      .stop_cnt_o            (stop_cnt),
      .prv_o                 (dcsr_prv_q),
      .dpc_o                 (dpc_q),
      .stoptime_o            (csr_stoptime_o)
  );

  // ---------------------------------------------------------------------------------------
  // Triggers (tselect, tdata1-3, tinfo, tcontrol): tcontrol follows traps into M and mret
  // ---------------------------------------------------------------------------------------
  logic trap_to_m;
  assign trap_to_m = rob_csr_trap_i.valid
      && !((priv_q != PRIV_M) && (rob_csr_trap_i.irq ? mideleg_q[rob_csr_trap_i.code[3:0]]
                                                     : medeleg_q[{1'b0, rob_csr_trap_i.code}]));

  wk_dbg_trig u_trig (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_valid_i   (wr_en),
      .wr_addr_i    (hw_addr_q),
      .wr_data_i    (hw_data_q),
      .rd_addr_i    (rd_addr),
      .rd_hit_o     (trig_hit),
      .rd_data_o    (trig_data),
      .debug_mode_i (csr_state_o.debug_mode),
      .trap_m_i     (trap_to_m),
      .mret_i       (rob_csr_cmt_i.mret),
      .mstatus_mie_i(mst_q.mie),
      .mstatus_sie_i(mst_q.sie),
      .medeleg_bp_i (medeleg_q[int'(EXC_BREAKPOINT)]),
      .trig_cfg_o   (csr_trig_cfg_o)
  );

  // ---------------------------------------------------------------------------------------
  // Legality of the request (combinational, EX1)
  // ---------------------------------------------------------------------------------------
  logic illegal;
  logic any_hit;
  logic priv_ok;
  logic read_only;
  logic counter_off;
  logic satp_trapped;
  logic fp_addr;
  logic fp_off;
  logic debug_only;

  assign any_hit = status_hit || regs_hit || buserr_hit || cnt_hit || pmp_hit || dbg_hit
      || trig_hit;
  assign priv_ok = (2'(priv_q) >= rd_addr[9:8]);
  assign read_only = (rd_addr[11:10] == 2'b11);
  // Counter views: mcounteren gates S and U, scounteren gates U.
  assign counter_off  = (rd_addr[11:5] == UCOUNTER_PAGE)
                      && (((priv_q != PRIV_M) && !mcounteren_q[rd_addr[4:0]])
                          || ((priv_q == PRIV_U) && !scounteren_q[rd_addr[4:0]]));
  assign satp_trapped = (rd_addr == 12'(CSR_SATP)) && (priv_q == PRIV_S) && mst_q.tvm;
  assign fp_addr      = (rd_addr == 12'(CSR_FFLAGS)) || (rd_addr == 12'(CSR_FRM))
                      || (rd_addr == 12'(CSR_FCSR));
  assign fp_off = fp_addr && (mst_q.fs == FsOff);
  // The debug-mode registers are accessible in debug mode only (the privilege is M there).
  assign debug_only = (rd_addr[11:4] == DEBUG_PAGE) && !debug_mode_q;
  assign illegal      = !any_hit || !priv_ok
                      || (exu_csr_req_i.write && read_only) || counter_off || satp_trapped
                      || fp_off || debug_only;

  // ---------------------------------------------------------------------------------------
  // Read value and write value (combinational, EX1)
  // ---------------------------------------------------------------------------------------
  wk_xlen_t rdata;
  wk_xlen_t rmw_old;
  wk_xlen_t wdata;

  // Every module reads zero for an address it does not hold.
  assign rdata = status_data | regs_data | buserr_data | cnt_data | pmp_data | dbg_data | trig_data;

  // In a read-modify-write of mip only the software SEIP bit takes part.
  always_comb begin
    rmw_old = rdata;
    if (rd_addr == 12'(CSR_MIP)) rmw_old[int'(IRQ_S_EXT)] = seip_sw_q;
    case (exu_csr_req_i.op)
      OP_CSRRS: wdata = rmw_old | exu_csr_req_i.operand;
      OP_CSRRC: wdata = rmw_old & ~exu_csr_req_i.operand;
      default:  wdata = exu_csr_req_i.operand;
    endcase
  end

  assign csr_exu_rsp_o.illegal = illegal;
  assign csr_exu_rsp_o.rdata   = rdata;

  // ---------------------------------------------------------------------------------------
  // Held write and its application at commit
  // ---------------------------------------------------------------------------------------
  assign hw_capture            = exu_csr_req_i.valid && exu_csr_req_i.write && !illegal && !flush_i;
  assign wr_en                 = rob_csr_cmt_i.csr_commit && hw_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hw_valid_q <= 1'b0;
    end else if (flush_i || wr_en) begin
      hw_valid_q <= 1'b0;
    end else if (hw_capture) begin
      hw_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hw_capture) begin
      hw_addr_q <= rd_addr;
      hw_data_q <= wdata;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  always_comb begin
    csr_rob_o.priv      = priv_q;
    csr_rob_o.tw        = mst_q.tw;
    csr_rob_o.tsr       = mst_q.tsr;
    csr_rob_o.tvm       = mst_q.tvm;
    csr_rob_o.irq_valid = irq_valid;
    csr_rob_o.irq_code  = irq_code;
    csr_rob_o.wake      = wake;
    csr_rob_o.mepc      = mepc_q;
    csr_rob_o.sepc      = sepc_q;
  end

  // Debug mode, to the commit unit.
  always_comb begin
    csr_rob_o.debug_mode      = debug_mode_q;
    csr_rob_o.haltreq         = haltreq_q;
    csr_rob_o.resethalt       = resethalt_q;
    csr_rob_o.resethalt_cause = resethalt_cause;
    csr_rob_o.step            = dcsr_step_q;
    csr_rob_o.ebreak_dbg      = dcsr_ebreak;
    csr_rob_o.dpc             = dpc_q;
  end

  always_comb begin
    csr_state_o.priv = priv_q;
    // In debug mode MPRV applies only with dcsr.mprven.
    csr_state_o.ld_st_priv = (mst_q.mprv && (!debug_mode_q || dcsr_mprven_q))
                           ? wk_priv_e'(mst_q.mpp) : priv_q;
    csr_state_o.sum = mst_q.sum;
    csr_state_o.mxr = mst_q.mxr;
    csr_state_o.satp_mode = satp_sv39_q ? SatpModeSv39 : SatpModeBare;
    csr_state_o.satp_asid = satp_asid_q;
    csr_state_o.satp_ppn = satp_ppn_q;
    csr_state_o.fs = mst_q.fs;
    csr_state_o.frm = frm_q;
    csr_state_o.wkctrl = wkctrl_q;
    csr_state_o.debug_mode = debug_mode_q;
    // The counter-enable rule of counter_off, for the decoder's serialize rule.
    case (priv_q)
      PRIV_M:  csr_state_o.ucnt_read_ok = '1;
      PRIV_S:  csr_state_o.ucnt_read_ok = mcounteren_q;
      default: csr_state_o.ucnt_read_ok = mcounteren_q & scounteren_q;
    endcase
  end

  assign csr_mmu_adue_o = menvcfg_adue_q;

  // The mie bits of the four interrupt lines, in the power controller's order: QACTIVE rises
  // for a line enabled here even while the core clock is stopped.
  assign csr_pmu_irq_en_o = {
    mie_q[int'(IRQ_M_EXT)],
    mie_q[int'(IRQ_S_EXT)],
    mie_q[int'(IRQ_M_TIMER)],
    mie_q[int'(IRQ_M_SOFT)]
  };

  // Unused: the read side-effect flag (no CSR has read side effects); SPIE, MPIE and SPP
  // (read and xRET only, inside wk_csr_status).
  logic unused_inputs;
  assign unused_inputs = ^{exu_csr_req_i.read, mst_q.spie, mst_q.mpie, mst_q.spp};

endmodule
