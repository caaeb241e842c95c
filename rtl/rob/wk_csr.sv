// wk_csr: the CSR file of the M, S and U modes (doc/registers.rst lists every register).
// Access: exu_csr_req_i from ALU0 in EX1; csr_exu_rsp_o (read value and legality) is
// combinational from it. A legal write is computed at once and held with its address; it is
// applied with the WARL rules when the commit unit reports the op's commit (rob_csr_cmt_i, one
// cycle after the commit) and dropped by a flush. Traps (rob_csr_trap_i): the vector is
// combinational from the request (csr_rob_trap_pc_o) and the state is updated at the end of
// the cycle; mret and sret likewise from rob_csr_cmt_i. The interrupt request and wake are
// registered in wk_csr_irq. csr_state_o and the other outputs come from flops.
module wk_csr
  import wk_pkg::*;
  import wk_rob_pkg::*;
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
    // Access from ALU0
    input wk_csr_req_t exu_csr_req_i,
    output wk_csr_rsp_t csr_exu_rsp_o,
    // Commit unit
    input wk_rob_trap_t rob_csr_trap_i,
    input wk_rob_csr_cmt_t rob_csr_cmt_i,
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
    output logic [3:0] csr_pmu_irq_en_o  // mie {MEIE, SEIE, MTIE, MSIE}, for QACTIVE
);

  // ---------------------------------------------------------------------------------------
  // Field positions and WARL masks
  // ---------------------------------------------------------------------------------------
  localparam int unsigned StSie = 1;
  localparam int unsigned StMie = 3;
  localparam int unsigned StSpie = 5;
  localparam int unsigned StMpie = 7;
  localparam int unsigned StSpp = 8;
  localparam int unsigned StMpp = 11;  // [12:11]
  localparam int unsigned StFs = 13;  // [14:13]
  localparam int unsigned StMprv = 17;
  localparam int unsigned StSum = 18;
  localparam int unsigned StMxr = 19;
  localparam int unsigned MenvcfgAdue = 61;  // menvcfg.ADUE (Svadu)
  localparam int unsigned StTvm = 20;
  localparam int unsigned StTw = 21;
  localparam int unsigned StTsr = 22;
  localparam int unsigned StUxl = 32;  // [33:32]
  localparam int unsigned StSxl = 34;  // [35:34]
  localparam int unsigned StSd = 63;

  localparam logic [1:0] Xlen64 = 2'd2;
  localparam logic [1:0] FsOff = 2'd0;
  localparam logic [1:0] FsDirty = 2'd3;

  // Exceptions that can be delegated (the reference model's set) and delegable interrupts.
  // Instruction address misaligned [0] cannot occur (C is always present, IALIGN is 16), so
  // its bit reads zero, as in the reference model.
  localparam wk_xlen_t MedelegMask = 64'h0000_0000_000C_B3FE;
  localparam logic [11:0] MidelegMask = 12'h222;  // SSI, STI, SEI
  localparam logic [11:0] MieMask = 12'hAAA;  // SSI, MSI, STI, MTI, SEI, MEI

  // misa: MXL = 2, A, C, I, M, S, U, and F, D with the FPU.
  localparam wk_xlen_t MisaBase = 64'h8000_0000_0014_1105;
  localparam wk_xlen_t MisaFp = 64'h0000_0000_0000_0028;
  localparam wk_xlen_t Misa = FPU_PRESENT ? (MisaBase | MisaFp) : MisaBase;

  localparam logic [3:0] SatpModeBare = 4'd0;
  localparam logic [3:0] SatpModeSv39 = 4'd8;

  localparam logic [6:0] UCOUNTER_PAGE = 7'h60;  // 0xC00 to 0xC1F

  typedef struct packed {
    logic       sie;
    logic       mie;
    logic       spie;
    logic       mpie;
    logic       spp;
    logic [1:0] mpp;
    logic [1:0] fs;
    logic       mprv;
    logic       sum;
    logic       mxr;
    logic       tvm;
    logic       tw;
    logic       tsr;
  } mstatus_t;

  // ---------------------------------------------------------------------------------------
  // State (architectural: every register is reset to the reference model's value)
  // ---------------------------------------------------------------------------------------
  wk_priv_e                        priv_q;
  mstatus_t                        mst_q;
  wk_xlen_t                        medeleg_q;
  logic     [                11:0] mideleg_q;
  logic     [                11:0] mie_q;
  logic                            ssip_q;
  logic                            stip_q;
  logic                            seip_sw_q;
  wk_xlen_t                        mtvec_q;  // bit 1 always zero
  wk_xlen_t                        stvec_q;
  wk_xlen_t                        mepc_q;  // bit 0 always zero
  wk_xlen_t                        sepc_q;
  wk_xlen_t                        mcause_q;
  wk_xlen_t                        scause_q;
  wk_xlen_t                        mtval_q;
  wk_xlen_t                        stval_q;
  wk_xlen_t                        mscratch_q;
  wk_xlen_t                        sscratch_q;
  logic                            satp_sv39_q;
  logic     [                15:0] satp_asid_q;
  logic     [                43:0] satp_ppn_q;
  logic                            menvcfg_adue_q;
  logic     [                31:0] mcounteren_q;
  logic     [                31:0] scounteren_q;
  logic     [        WKCTRL_W-1:0] wkctrl_q;
  logic                            buserr_pending_q;
  logic                            buserr_overflow_q;
  logic     [                 1:0] buserr_resp_q;
  logic     [                 3:0] buserr_id_q;
  logic     [PADDR_W-1:LINE_OFF_W] buserr_line_q;
  logic                            buserr_drain_q;
  logic     [                 4:0] fflags_q;
  logic     [                 2:0] frm_q;

  // Held write of the CSR op in the ROB
  logic                            hw_valid_q;
  logic     [                11:0] hw_addr_q;
  wk_xlen_t                        hw_data_q;

  // ---------------------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------------------
  logic     [                11:0] mip;
  logic                            irq_valid;
  logic     [                 4:0] irq_code;
  logic                            wake;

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

  // ---------------------------------------------------------------------------------------
  // Read values of the composite registers
  // ---------------------------------------------------------------------------------------
  wk_xlen_t mstatus_rd;
  wk_xlen_t sstatus_rd;
  wk_xlen_t satp_rd;
  wk_xlen_t buserr_rd;

  always_comb begin
    mstatus_rd = '0;
    mstatus_rd[StSie] = mst_q.sie;
    mstatus_rd[StMie] = mst_q.mie;
    mstatus_rd[StSpie] = mst_q.spie;
    mstatus_rd[StMpie] = mst_q.mpie;
    mstatus_rd[StSpp] = mst_q.spp;
    mstatus_rd[StMpp+:2] = mst_q.mpp;
    mstatus_rd[StFs+:2] = mst_q.fs;
    mstatus_rd[StMprv] = mst_q.mprv;
    mstatus_rd[StSum] = mst_q.sum;
    mstatus_rd[StMxr] = mst_q.mxr;
    mstatus_rd[StTvm] = mst_q.tvm;
    mstatus_rd[StTw] = mst_q.tw;
    mstatus_rd[StTsr] = mst_q.tsr;
    mstatus_rd[StUxl+:2] = Xlen64;
    mstatus_rd[StSxl+:2] = Xlen64;
    mstatus_rd[StSd] = (mst_q.fs == FsDirty);
    sstatus_rd = '0;
    sstatus_rd[StSie] = mst_q.sie;
    sstatus_rd[StSpie] = mst_q.spie;
    sstatus_rd[StSpp] = mst_q.spp;
    sstatus_rd[StFs+:2] = mst_q.fs;
    sstatus_rd[StSum] = mst_q.sum;
    sstatus_rd[StMxr] = mst_q.mxr;
    sstatus_rd[StUxl+:2] = Xlen64;
    sstatus_rd[StSd] = (mst_q.fs == FsDirty);
    satp_rd = {satp_sv39_q ? SatpModeSv39 : SatpModeBare, satp_asid_q, satp_ppn_q};
    buserr_rd = '0;
    buserr_rd[WKBUSERR_PENDING_BIT] = buserr_pending_q;
    buserr_rd[WKBUSERR_OVERFLOW_BIT] = buserr_overflow_q;
    buserr_rd[WKBUSERR_RESP_LSB+:2] = buserr_resp_q;
    buserr_rd[WKBUSERR_ID_LSB+:4] = buserr_id_q;
    buserr_rd[WKBUSERR_DRAIN_BIT] = buserr_drain_q;
  end

  // ---------------------------------------------------------------------------------------
  // Read and legality of the request (combinational, EX1)
  // ---------------------------------------------------------------------------------------
  logic     [11:0] rd_addr;
  logic            main_hit;
  wk_xlen_t        main_data;
  logic            cnt_hit;
  wk_xlen_t        cnt_data;
  logic            pmp_hit;
  wk_xlen_t        pmp_data;
  logic            fp_addr;

  assign rd_addr = exu_csr_req_i.addr;

  always_comb begin
    main_hit  = 1'b1;
    main_data = '0;
    fp_addr   = 1'b0;
    case (rd_addr)
      12'(CSR_SSTATUS):      main_data = sstatus_rd;
      12'(CSR_SIE):          main_data = 64'(mie_q & mideleg_q);
      12'(CSR_STVEC):        main_data = stvec_q;
      12'(CSR_SCOUNTEREN):   main_data = 64'(scounteren_q);
      // FIOM of senvcfg and menvcfg is read-only 0 (WARL), as in the co-simulation's Spike.
      12'(CSR_SENVCFG):      main_data = '0;
      12'(CSR_SSCRATCH):     main_data = sscratch_q;
      12'(CSR_SEPC):         main_data = sepc_q;
      12'(CSR_SCAUSE):       main_data = scause_q;
      12'(CSR_STVAL):        main_data = stval_q;
      12'(CSR_SIP):          main_data = 64'(mip & mideleg_q);
      12'(CSR_SATP):         main_data = satp_rd;
      12'(CSR_MVENDORID):    main_data = '0;
      12'(CSR_MARCHID):      main_data = MARCHID;
      12'(CSR_MIMPID):       main_data = MIMPID;
      12'(CSR_MHARTID):      main_data = hart_id_i;
      12'(CSR_MCONFIGPTR):   main_data = '0;
      12'(CSR_MSTATUS):      main_data = mstatus_rd;
      12'(CSR_MISA):         main_data = Misa;
      12'(CSR_MEDELEG):      main_data = medeleg_q;
      12'(CSR_MIDELEG):      main_data = 64'(mideleg_q);
      12'(CSR_MIE):          main_data = 64'(mie_q);
      12'(CSR_MTVEC):        main_data = mtvec_q;
      12'(CSR_MCOUNTEREN):   main_data = 64'(mcounteren_q);
      12'(CSR_MENVCFG):      main_data = {2'b00, menvcfg_adue_q, 61'd0};
      12'(CSR_MSCRATCH):     main_data = mscratch_q;
      12'(CSR_MEPC):         main_data = mepc_q;
      12'(CSR_MCAUSE):       main_data = mcause_q;
      12'(CSR_MTVAL):        main_data = mtval_q;
      12'(CSR_MIP):          main_data = 64'(mip);
      12'(CSR_TIME):         main_data = time_i;
      12'(CSR_WKCTRL):       main_data = 64'(wkctrl_q);
      12'(CSR_WKBUSERR):     main_data = buserr_rd;
      12'(CSR_WKBUSERRADDR): main_data = 64'({buserr_line_q, {LINE_OFF_W{1'b0}}});
      12'(CSR_FFLAGS): begin
        main_hit  = FPU_PRESENT;
        fp_addr   = 1'b1;
        main_data = 64'(fflags_q);
      end
      12'(CSR_FRM): begin
        main_hit  = FPU_PRESENT;
        fp_addr   = 1'b1;
        main_data = 64'(frm_q);
      end
      12'(CSR_FCSR): begin
        main_hit  = FPU_PRESENT;
        fp_addr   = 1'b1;
        main_data = 64'({frm_q, fflags_q});
      end
      default:               main_hit = 1'b0;
    endcase
  end

  logic illegal;
  logic priv_ok;
  logic read_only;
  logic counter_off;
  logic satp_trapped;
  logic fp_off;

  assign priv_ok = (2'(priv_q) >= rd_addr[9:8]);
  assign read_only = (rd_addr[11:10] == 2'b11);
  // Counter views: mcounteren gates S and U, scounteren gates U.
  assign counter_off  = (rd_addr[11:5] == UCOUNTER_PAGE)
                      && (((priv_q != PRIV_M) && !mcounteren_q[rd_addr[4:0]])
                          || ((priv_q == PRIV_U) && !scounteren_q[rd_addr[4:0]]));
  assign satp_trapped = (rd_addr == 12'(CSR_SATP)) && (priv_q == PRIV_S) && mst_q.tvm;
  assign fp_off = fp_addr && (mst_q.fs == FsOff);
  assign illegal      = !(main_hit || cnt_hit || pmp_hit) || !priv_ok
                      || (exu_csr_req_i.write && read_only) || counter_off || satp_trapped
                      || fp_off;

  wk_xlen_t rdata;
  wk_xlen_t rmw_old;
  wk_xlen_t wdata;

  assign rdata = main_data | cnt_data | pmp_data;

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
  logic hw_capture;
  logic wr_en;

  assign hw_capture = exu_csr_req_i.valid && exu_csr_req_i.write && !illegal && !flush_i;
  assign wr_en      = rob_csr_cmt_i.csr_commit && hw_valid_q;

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

  // Write enable of one address.
  function automatic logic we_of(logic en, logic [11:0] addr, wk_csr_addr_e a);
    return en && (addr == 12'(a));
  endfunction

  wk_xlen_t w;
  assign w = hw_data_q;

  // ---------------------------------------------------------------------------------------
  // Privilege and mstatus: trap, mret, sret, CSR write, FP dirty
  // ---------------------------------------------------------------------------------------
  logic        trap_deleg;  // the trap goes to S
  logic [15:0] mideleg_ext;

  assign mideleg_ext = {4'b0, mideleg_q};

  assign trap_deleg = (priv_q != PRIV_M)
                    && (rob_csr_trap_i.irq ? mideleg_ext[rob_csr_trap_i.code[3:0]]
                                           : medeleg_q[{1'b0, rob_csr_trap_i.code}]);

  mstatus_t mst_d;
  wk_priv_e priv_d;

  always_comb begin
    mst_d  = mst_q;
    priv_d = priv_q;
    if (we_of(wr_en, hw_addr_q, CSR_MSTATUS)) begin
      mst_d.sie  = w[StSie];
      mst_d.mie  = w[StMie];
      mst_d.spie = w[StSpie];
      mst_d.mpie = w[StMpie];
      mst_d.spp  = w[StSpp];
      // MPP = 2 (reserved) is stored as U.
      mst_d.mpp  = (w[StMpp+:2] == 2'd2) ? 2'(PRIV_U) : w[StMpp+:2];
      mst_d.fs   = w[StFs+:2];
      mst_d.mprv = w[StMprv];
      mst_d.sum  = w[StSum];
      mst_d.mxr  = w[StMxr];
      mst_d.tvm  = w[StTvm];
      mst_d.tw   = w[StTw];
      mst_d.tsr  = w[StTsr];
    end
    if (we_of(wr_en, hw_addr_q, CSR_SSTATUS)) begin
      mst_d.sie  = w[StSie];
      mst_d.spie = w[StSpie];
      mst_d.spp  = w[StSpp];
      mst_d.fs   = w[StFs+:2];
      mst_d.sum  = w[StSum];
      mst_d.mxr  = w[StMxr];
    end
    // FP state written by an FP op or an FP CSR.
    if (FPU_PRESENT && (rob_csr_cmt_i.fp_dirty || we_of(
            wr_en, hw_addr_q, CSR_FFLAGS
        ) || we_of(
            wr_en, hw_addr_q, CSR_FRM
        ) || we_of(
            wr_en, hw_addr_q, CSR_FCSR
        ))) begin
      mst_d.fs = FsDirty;
    end
    if (rob_csr_cmt_i.mret) begin
      priv_d     = wk_priv_e'(mst_q.mpp);
      mst_d.mie  = mst_q.mpie;
      mst_d.mpie = 1'b1;
      mst_d.mpp  = 2'(PRIV_U);
      if (mst_q.mpp != 2'(PRIV_M)) mst_d.mprv = 1'b0;
    end
    if (rob_csr_cmt_i.sret) begin
      priv_d     = mst_q.spp ? PRIV_S : PRIV_U;
      mst_d.sie  = mst_q.spie;
      mst_d.spie = 1'b1;
      mst_d.spp  = 1'b0;
      mst_d.mprv = 1'b0;  // SPP is never M
    end
    if (rob_csr_trap_i.valid) begin
      if (trap_deleg) begin
        priv_d     = PRIV_S;
        mst_d.spie = mst_q.sie;
        mst_d.sie  = 1'b0;
        mst_d.spp  = (priv_q == PRIV_S);
      end else begin
        priv_d     = PRIV_M;
        mst_d.mpie = mst_q.mie;
        mst_d.mie  = 1'b0;
        mst_d.mpp  = 2'(priv_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priv_q <= PRIV_M;
      mst_q  <= '0;
    end else begin
      priv_q <= priv_d;
      mst_q  <= mst_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Trap registers: xepc, xcause, xtval
  // ---------------------------------------------------------------------------------------
  wk_xlen_t trap_cause;
  logic     trap_m;
  logic     trap_s;

  assign trap_cause = {rob_csr_trap_i.irq, 58'b0, rob_csr_trap_i.code};
  assign trap_m     = rob_csr_trap_i.valid && !trap_deleg;
  assign trap_s     = rob_csr_trap_i.valid && trap_deleg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mepc_q   <= '0;
      mcause_q <= '0;
      mtval_q  <= '0;
      sepc_q   <= '0;
      scause_q <= '0;
      stval_q  <= '0;
    end else begin
      if (trap_m) begin
        mepc_q   <= {rob_csr_trap_i.epc[63:1], 1'b0};
        mcause_q <= trap_cause;
        mtval_q  <= rob_csr_trap_i.tval;
      end else begin
        if (we_of(wr_en, hw_addr_q, CSR_MEPC)) mepc_q <= {w[63:1], 1'b0};
        if (we_of(wr_en, hw_addr_q, CSR_MCAUSE)) mcause_q <= w;
        if (we_of(wr_en, hw_addr_q, CSR_MTVAL)) mtval_q <= w;
      end
      if (trap_s) begin
        sepc_q   <= {rob_csr_trap_i.epc[63:1], 1'b0};
        scause_q <= trap_cause;
        stval_q  <= rob_csr_trap_i.tval;
      end else begin
        if (we_of(wr_en, hw_addr_q, CSR_SEPC)) sepc_q <= {w[63:1], 1'b0};
        if (we_of(wr_en, hw_addr_q, CSR_SCAUSE)) scause_q <= w;
        if (we_of(wr_en, hw_addr_q, CSR_STVAL)) stval_q <= w;
      end
    end
  end

  // Trap vector: BASE, plus four times the code for a vectored interrupt.
  wk_xlen_t trap_tvec;

  always_comb begin
    trap_tvec = trap_deleg ? stvec_q : mtvec_q;
    csr_rob_trap_pc_o = {trap_tvec[63:2], 2'b00};
    if (trap_tvec[0] && rob_csr_trap_i.irq) begin
      csr_rob_trap_pc_o = csr_rob_trap_pc_o + {57'b0, rob_csr_trap_i.code, 2'b00};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Plain read/write registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      medeleg_q      <= '0;
      mideleg_q      <= '0;
      mie_q          <= '0;
      mtvec_q        <= '0;
      stvec_q        <= '0;
      mscratch_q     <= '0;
      sscratch_q     <= '0;
      menvcfg_adue_q <= 1'b0;
      mcounteren_q   <= '0;
      scounteren_q   <= '0;
      wkctrl_q       <= '1;
    end else begin
      if (we_of(wr_en, hw_addr_q, CSR_MEDELEG)) medeleg_q <= w & MedelegMask;
      if (we_of(wr_en, hw_addr_q, CSR_MIDELEG)) mideleg_q <= w[11:0] & MidelegMask;
      if (we_of(wr_en, hw_addr_q, CSR_MIE)) mie_q <= w[11:0] & MieMask;
      // sie writes the delegated bits of mie only.
      if (we_of(wr_en, hw_addr_q, CSR_SIE)) mie_q <= (mie_q & ~mideleg_q) | (w[11:0] & mideleg_q);
      // MODE bit 1 is not stored: 2 gives direct, 3 vectored.
      if (we_of(wr_en, hw_addr_q, CSR_MTVEC)) mtvec_q <= {w[63:2], 1'b0, w[0]};
      if (we_of(wr_en, hw_addr_q, CSR_STVEC)) stvec_q <= {w[63:2], 1'b0, w[0]};
      if (we_of(wr_en, hw_addr_q, CSR_MSCRATCH)) mscratch_q <= w;
      if (we_of(wr_en, hw_addr_q, CSR_SSCRATCH)) sscratch_q <= w;
      if (we_of(wr_en, hw_addr_q, CSR_MENVCFG)) menvcfg_adue_q <= w[MenvcfgAdue];
      if (we_of(wr_en, hw_addr_q, CSR_MCOUNTEREN)) mcounteren_q <= w[31:0];
      if (we_of(wr_en, hw_addr_q, CSR_SCOUNTEREN)) scounteren_q <= w[31:0];
      if (we_of(wr_en, hw_addr_q, CSR_WKCTRL)) wkctrl_q <= w[WKCTRL_W-1:0];
    end
  end

  // Software-writable pending bits: SSIP also through sip when delegated.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ssip_q    <= 1'b0;
      stip_q    <= 1'b0;
      seip_sw_q <= 1'b0;
    end else if (we_of(wr_en, hw_addr_q, CSR_MIP)) begin
      ssip_q    <= w[int'(IRQ_S_SOFT)];
      stip_q    <= w[int'(IRQ_S_TIMER)];
      seip_sw_q <= w[int'(IRQ_S_EXT)];
    end else if (we_of(wr_en, hw_addr_q, CSR_SIP) && mideleg_q[int'(IRQ_S_SOFT)]) begin
      ssip_q <= w[int'(IRQ_S_SOFT)];
    end
  end

  // satp: MODE Bare or Sv39; any other MODE leaves the whole register unchanged.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      satp_sv39_q <= 1'b0;
      satp_asid_q <= '0;
      satp_ppn_q  <= '0;
    end else if (we_of(
            wr_en, hw_addr_q, CSR_SATP
        ) && ((w[63:60] == SatpModeBare) || (w[63:60] == SatpModeSv39))) begin
      satp_sv39_q <= (w[63:60] == SatpModeSv39);
      satp_asid_q <= w[59:44];
      satp_ppn_q  <= w[43:0];
    end
  end

  // FP CSRs exist only with the FPU.
  if (FPU_PRESENT) begin : g_fp
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fflags_q <= '0;
        frm_q    <= '0;
      end else begin
        // Flags of the FP ops retired in the previous cycle accrue; a CSR op commits alone,
        // so its write never meets them (it would win).
        if (rob_csr_cmt_i.fflags != '0) fflags_q <= fflags_q | rob_csr_cmt_i.fflags;
        if (we_of(wr_en, hw_addr_q, CSR_FFLAGS)) fflags_q <= w[4:0];
        if (we_of(wr_en, hw_addr_q, CSR_FRM)) frm_q <= w[2:0];
        if (we_of(wr_en, hw_addr_q, CSR_FCSR)) begin
          frm_q    <= w[7:5];
          fflags_q <= w[4:0];
        end
      end
    end
  end else begin : g_no_fp
    assign fflags_q = '0;
    assign frm_q    = '0;
  end

  // Bus-error status: the first error since the last clear is recorded; an error in the
  // cycle of a clearing write is recorded after the clear. Two sources: write-back errors
  // (bus interface) and stores dropped at the drain (LSU); in one cycle the bus interface's is
  // recorded and the other counts as a further error.
  logic buserr_clear;
  logic overflow_clear;
  logic pending_kept;
  logic overflow_kept;
  logic buserr_any;
  logic buserr_both;

  assign buserr_any = biu_csr_buserr_valid_i || lsu_csr_buserr_valid_i;
  assign buserr_both = biu_csr_buserr_valid_i && lsu_csr_buserr_valid_i;

  assign buserr_clear = we_of(wr_en, hw_addr_q, CSR_WKBUSERR) && w[WKBUSERR_PENDING_BIT];
  assign overflow_clear = buserr_clear || (we_of(
      wr_en, hw_addr_q, CSR_WKBUSERR
  ) && w[WKBUSERR_OVERFLOW_BIT]);
  assign pending_kept = buserr_pending_q && !buserr_clear;
  assign overflow_kept = buserr_overflow_q && !overflow_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buserr_pending_q  <= 1'b0;
      buserr_overflow_q <= 1'b0;
      buserr_resp_q     <= '0;
      buserr_id_q       <= '0;
      buserr_line_q     <= '0;
      buserr_drain_q    <= 1'b0;
    end else begin
      buserr_pending_q  <= pending_kept || buserr_any;
      buserr_overflow_q <= overflow_kept || (buserr_any && pending_kept) || buserr_both;
      if (biu_csr_buserr_valid_i && !pending_kept) begin
        buserr_resp_q  <= biu_csr_buserr_resp_i;
        buserr_id_q    <= biu_csr_buserr_id_i;
        buserr_line_q  <= biu_csr_buserr_addr_i[PADDR_W-1:LINE_OFF_W];
        buserr_drain_q    <= 1'b0;
      end else if (lsu_csr_buserr_valid_i && !pending_kept) begin
        buserr_resp_q  <= '0;
        buserr_id_q    <= '0;
        buserr_line_q  <= lsu_csr_buserr_addr_i[PADDR_W-1:LINE_OFF_W];
        buserr_drain_q <= 1'b1;
      end
    end
  end

  assign bus_error_irq_o = buserr_pending_q;

  // ---------------------------------------------------------------------------------------
  // Counters and PMP
  // ---------------------------------------------------------------------------------------
  wk_csr_counters #(
      .HPM_N(HPM_N)
  ) u_counters (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .retired_i   (rob_csr_cmt_i.retired),
      .events_i    (evt_csr_events_i),
      .events_occ_i(evt_csr_occ_i),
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

  always_comb begin
    csr_state_o.priv       = priv_q;
    csr_state_o.ld_st_priv = mst_q.mprv ? wk_priv_e'(mst_q.mpp) : priv_q;
    csr_state_o.sum        = mst_q.sum;
    csr_state_o.mxr        = mst_q.mxr;
    csr_state_o.satp_mode  = satp_sv39_q ? SatpModeSv39 : SatpModeBare;
    csr_state_o.satp_asid  = satp_asid_q;
    csr_state_o.satp_ppn   = satp_ppn_q;
    csr_state_o.fs         = mst_q.fs;
    csr_state_o.frm        = frm_q;
    csr_state_o.wkctrl     = wkctrl_q;
    // The counter-enable rule of counter_off, for the decoder's serialize rule.
    case (priv_q)
      PRIV_M:  csr_state_o.ucnt_read_ok = '1;
      PRIV_S:  csr_state_o.ucnt_read_ok = mcounteren_q;
      default: csr_state_o.ucnt_read_ok = mcounteren_q & scounteren_q;
    endcase
  end

  // Unused: the read side-effect flag (no CSR has read side effects), the offset of the line
  // address, bit 1 of xtvec (always zero).
  assign csr_mmu_adue_o = menvcfg_adue_q;

  logic unused_inputs;
  assign unused_inputs = ^{exu_csr_req_i.read, biu_csr_buserr_addr_i[LINE_OFF_W-1:0],
                           lsu_csr_buserr_addr_i[LINE_OFF_W-1:0], trap_tvec[1]};

  // The mie bits of the four interrupt lines, in the power controller's order: QACTIVE rises
  // for a line enabled here even while the core clock is stopped.
  assign csr_pmu_irq_en_o = {
    mie_q[int'(IRQ_M_EXT)],
    mie_q[int'(IRQ_S_EXT)],
    mie_q[int'(IRQ_M_TIMER)],
    mie_q[int'(IRQ_M_SOFT)]
  };

endmodule
