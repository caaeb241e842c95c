// wk_csr_regs: the read/write registers of the CSR file outside mstatus, the trap registers,
// the counters, PMP and the bus-error record: medeleg, mideleg, mie/sie, the software bits
// of mip/sip, mtvec, stvec, mscratch, sscratch, satp, menvcfg/senvcfg, mcounteren,
// scounteren, wkctrl, fflags/frm/fcsr (with the FPU), and the read-only identification
// registers, misa, mhartid and time. The held CSR write (wr_valid_i at commit) and the flags
// of the FP ops retired in the previous cycle (fflags_i) take effect at the end of the cycle,
// with the WARL rules of doc/registers.rst. Reads (rd_addr_i) are combinational; the state
// outputs come from flops.
module wk_csr_regs
  import wk_pkg::*;
  import wk_csr_pkg::*;
#(
    parameter bit          FPU_PRESENT = 1'b0,
    parameter logic [63:0] MARCHID     = 64'd0,
    parameter logic [63:0] MIMPID      = 64'd0
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Hart
    input  logic     [        63:0] hart_id_i,
    input  logic     [        63:0] time_i,
    // Held CSR write, applied at its commit
    input  logic                    wr_valid_i,
    input  logic     [        11:0] wr_addr_i,
    input  wk_xlen_t                wr_data_i,
    // FP exception flags of the ops retired in the previous cycle (commit unit)
    input  logic     [         4:0] fflags_i,
    // Pending interrupts (wk_csr_irq)
    input  logic     [        11:0] mip_i,
    // Read
    input  logic     [        11:0] rd_addr_i,
    output logic                    rd_hit_o,
    output wk_xlen_t                rd_data_o,
    // Trap delegation, interrupt enables and software pending bits
    output wk_xlen_t                medeleg_o,
    output logic     [        11:0] mideleg_o,
    output logic     [        11:0] mie_o,
    output logic                    ssip_o,
    output logic                    stip_o,
    output logic                    seip_sw_o,
    // Trap vectors (bit 1 always zero)
    output wk_xlen_t                mtvec_o,
    output wk_xlen_t                stvec_o,
    // Translation, environment, counter enables, custom control, FP rounding mode
    output logic                    satp_sv39_o,
    output logic     [        15:0] satp_asid_o,
    output logic     [        43:0] satp_ppn_o,
    output logic                    menvcfg_adue_o,
    output logic     [        31:0] mcounteren_o,
    output logic     [        31:0] scounteren_o,
    output logic     [WKCTRL_W-1:0] wkctrl_o,
    output logic     [         2:0] frm_o
);

  localparam wk_xlen_t Misa = FPU_PRESENT ? (MisaBase | MisaFp) : MisaBase;

  wk_xlen_t                medeleg_q;
  logic     [        11:0] mideleg_q;
  logic     [        11:0] mie_q;
  logic                    ssip_q;
  logic                    stip_q;
  logic                    seip_sw_q;
  wk_xlen_t                mtvec_q;  // bit 1 always zero
  wk_xlen_t                stvec_q;
  wk_xlen_t                mscratch_q;
  wk_xlen_t                sscratch_q;
  logic                    satp_sv39_q;
  logic     [        15:0] satp_asid_q;
  logic     [        43:0] satp_ppn_q;
  logic                    menvcfg_adue_q;
  logic     [        31:0] mcounteren_q;
  logic     [        31:0] scounteren_q;
  logic     [WKCTRL_W-1:0] wkctrl_q;
  logic     [         4:0] fflags_q;
  logic     [         2:0] frm_q;

  wk_xlen_t                w;
  assign w = wr_data_i;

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
      if (we_of(wr_valid_i, wr_addr_i, CSR_MEDELEG)) medeleg_q <= w & MedelegMask;
      if (we_of(wr_valid_i, wr_addr_i, CSR_MIDELEG)) mideleg_q <= w[11:0] & MidelegMask;
      if (we_of(wr_valid_i, wr_addr_i, CSR_MIE)) mie_q <= w[11:0] & MieMask;
      // sie writes the delegated bits of mie only.
      if (we_of(wr_valid_i, wr_addr_i, CSR_SIE)) begin
        mie_q <= (mie_q & ~mideleg_q) | (w[11:0] & mideleg_q);
      end
      // MODE bit 1 is not stored: 2 gives direct, 3 vectored.
      if (we_of(wr_valid_i, wr_addr_i, CSR_MTVEC)) mtvec_q <= {w[63:2], 1'b0, w[0]};
      if (we_of(wr_valid_i, wr_addr_i, CSR_STVEC)) stvec_q <= {w[63:2], 1'b0, w[0]};
      if (we_of(wr_valid_i, wr_addr_i, CSR_MSCRATCH)) mscratch_q <= w;
      if (we_of(wr_valid_i, wr_addr_i, CSR_SSCRATCH)) sscratch_q <= w;
      if (we_of(wr_valid_i, wr_addr_i, CSR_MENVCFG)) menvcfg_adue_q <= w[MenvcfgAdue];
      if (we_of(wr_valid_i, wr_addr_i, CSR_MCOUNTEREN)) mcounteren_q <= w[31:0];
      if (we_of(wr_valid_i, wr_addr_i, CSR_SCOUNTEREN)) scounteren_q <= w[31:0];
      if (we_of(wr_valid_i, wr_addr_i, CSR_WKCTRL)) wkctrl_q <= w[WKCTRL_W-1:0];
    end
  end

  // Software-writable pending bits: SSIP also through sip when delegated.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ssip_q    <= 1'b0;
      stip_q    <= 1'b0;
      seip_sw_q <= 1'b0;
    end else if (we_of(wr_valid_i, wr_addr_i, CSR_MIP)) begin
      ssip_q    <= w[int'(IRQ_S_SOFT)];
      stip_q    <= w[int'(IRQ_S_TIMER)];
      seip_sw_q <= w[int'(IRQ_S_EXT)];
    end else if (we_of(wr_valid_i, wr_addr_i, CSR_SIP) && mideleg_q[int'(IRQ_S_SOFT)]) begin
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
            wr_valid_i, wr_addr_i, CSR_SATP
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
        if (fflags_i != '0) fflags_q <= fflags_q | fflags_i;
        if (we_of(wr_valid_i, wr_addr_i, CSR_FFLAGS)) fflags_q <= w[4:0];
        if (we_of(wr_valid_i, wr_addr_i, CSR_FRM)) frm_q <= w[2:0];
        if (we_of(wr_valid_i, wr_addr_i, CSR_FCSR)) begin
          frm_q    <= w[7:5];
          fflags_q <= w[4:0];
        end
      end
    end
  end else begin : g_no_fp
    assign fflags_q = '0;
    assign frm_q    = '0;

    logic unused_fflags;
    assign unused_fflags = ^fflags_i;
  end

  // ---------------------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------------------
  wk_xlen_t satp_rd;

  assign satp_rd = {satp_sv39_q ? SatpModeSv39 : SatpModeBare, satp_asid_q, satp_ppn_q};

  always_comb begin
    rd_hit_o  = 1'b1;
    rd_data_o = '0;
    case (rd_addr_i)
      12'(CSR_SIE):        rd_data_o = 64'(mie_q & mideleg_q);
      12'(CSR_STVEC):      rd_data_o = stvec_q;
      12'(CSR_SCOUNTEREN): rd_data_o = 64'(scounteren_q);
      // FIOM of senvcfg and menvcfg is read-only 0 (WARL), as in the co-simulation's Spike.
      12'(CSR_SENVCFG):    rd_data_o = '0;
      12'(CSR_SSCRATCH):   rd_data_o = sscratch_q;
      12'(CSR_SIP):        rd_data_o = 64'(mip_i & mideleg_q);
      12'(CSR_SATP):       rd_data_o = satp_rd;
      12'(CSR_MVENDORID):  rd_data_o = '0;
      12'(CSR_MARCHID):    rd_data_o = MARCHID;
      12'(CSR_MIMPID):     rd_data_o = MIMPID;
      12'(CSR_MHARTID):    rd_data_o = hart_id_i;
      12'(CSR_MCONFIGPTR): rd_data_o = '0;
      12'(CSR_MISA):       rd_data_o = Misa;
      12'(CSR_MEDELEG):    rd_data_o = medeleg_q;
      12'(CSR_MIDELEG):    rd_data_o = 64'(mideleg_q);
      12'(CSR_MIE):        rd_data_o = 64'(mie_q);
      12'(CSR_MTVEC):      rd_data_o = mtvec_q;
      12'(CSR_MCOUNTEREN): rd_data_o = 64'(mcounteren_q);
      12'(CSR_MENVCFG):    rd_data_o = {2'b00, menvcfg_adue_q, 61'd0};
      12'(CSR_MSCRATCH):   rd_data_o = mscratch_q;
      12'(CSR_MIP):        rd_data_o = 64'(mip_i);
      12'(CSR_TIME):       rd_data_o = time_i;
      12'(CSR_WKCTRL):     rd_data_o = 64'(wkctrl_q);
      12'(CSR_FFLAGS): begin
        rd_hit_o  = FPU_PRESENT;
        rd_data_o = 64'(fflags_q);
      end
      12'(CSR_FRM): begin
        rd_hit_o  = FPU_PRESENT;
        rd_data_o = 64'(frm_q);
      end
      12'(CSR_FCSR): begin
        rd_hit_o  = FPU_PRESENT;
        rd_data_o = 64'({frm_q, fflags_q});
      end
      default:             rd_hit_o = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign medeleg_o      = medeleg_q;
  assign mideleg_o      = mideleg_q;
  assign mie_o          = mie_q;
  assign ssip_o         = ssip_q;
  assign stip_o         = stip_q;
  assign seip_sw_o      = seip_sw_q;
  assign mtvec_o        = mtvec_q;
  assign stvec_o        = stvec_q;
  assign satp_sv39_o    = satp_sv39_q;
  assign satp_asid_o    = satp_asid_q;
  assign satp_ppn_o     = satp_ppn_q;
  assign menvcfg_adue_o = menvcfg_adue_q;
  assign mcounteren_o   = mcounteren_q;
  assign scounteren_o   = scounteren_q;
  assign wkctrl_o       = wkctrl_q;
  assign frm_o          = frm_q;

endmodule
