// wk_csr_irq: interrupt lines, mip, and the interrupt to take.
// The four asynchronous lines pass through a two-stage wk_sync on clk_irq_i, the free-running
// core clock (never gated), so they are sampled in light idle too. mip = {MEIP, SEIP (software
// bit OR line), MTIP, STIP, MSIP, SSIP}. The interrupt to take: M-level candidates
// (pending, enabled in mie, not delegated) when the privilege is below M or MIE is set, else
// S-level candidates (delegated) when the privilege is U, or S with SIE; priority MEI, MSI,
// MTI, SEI, SSI, STI. irq_valid_o/irq_code_o and wake_o are registered on clk_i (one cycle
// after the state they are computed from); wake_comb_o (mip & mie non-zero) is combinational
// from flops for the power controller.
module wk_csr_irq
  import wk_pkg::*;
(
    input  logic            clk_i,          // commit unit clock (gated in light idle)
    input  logic            clk_irq_i,      // free-running core clock
    input  logic            rst_ni,
    // Interrupt lines, asynchronous
    input  logic            irq_m_ext_i,
    input  logic            irq_s_ext_i,
    input  logic            irq_m_timer_i,
    input  logic            irq_m_soft_i,
    // CSR state
    input  wk_priv_e        priv_i,
    input  logic            mstatus_mie_i,
    input  logic            mstatus_sie_i,
    input  logic     [11:0] mie_i,
    input  logic     [11:0] mideleg_i,
    input  logic            ssip_i,         // software-writable pending bits
    input  logic            stip_i,
    input  logic            seip_sw_i,
    // Results
    output logic     [11:0] mip_o,          // mip as read
    output logic            irq_valid_o,    // an interrupt is to be taken (registered)
    output logic     [ 4:0] irq_code_o,
    output logic            wake_o,         // mip & mie non-zero (registered)
    output logic            wake_comb_o     // the same, combinational from flops
);

  localparam int unsigned LinesW = 4;

  logic [LinesW-1:0] lines_async;
  logic [LinesW-1:0] lines_sync;

  assign lines_async = {irq_m_ext_i, irq_s_ext_i, irq_m_timer_i, irq_m_soft_i};

  wk_sync #(
      .WIDTH      (LinesW),
      .STAGES     (2),
      .RESET_VALUE('0)
  ) u_sync (
      .clk_i (clk_irq_i),
      .rst_ni(rst_ni),
      .d_i   (lines_async),
      .q_o   (lines_sync)
  );

  logic meip_line;
  logic seip_line;
  logic mtip_line;
  logic msip_line;

  assign {meip_line, seip_line, mtip_line, msip_line} = lines_sync;

  always_comb begin
    mip_o                    = '0;
    mip_o[int'(IRQ_S_SOFT)]  = ssip_i;
    mip_o[int'(IRQ_M_SOFT)]  = msip_line;
    mip_o[int'(IRQ_S_TIMER)] = stip_i;
    mip_o[int'(IRQ_M_TIMER)] = mtip_line;
    mip_o[int'(IRQ_S_EXT)]   = seip_sw_i || seip_line;
    mip_o[int'(IRQ_M_EXT)]   = meip_line;
  end

  logic [11:0] pending;
  logic [11:0] m_cand;
  logic [11:0] s_cand;
  logic [11:0] cand;
  logic        m_enabled;
  logic        s_enabled;

  assign pending   = mip_o & mie_i;
  assign m_enabled = (priv_i != PRIV_M) || mstatus_mie_i;
  assign s_enabled = (priv_i == PRIV_U) || ((priv_i == PRIV_S) && mstatus_sie_i);
  assign m_cand    = pending & ~mideleg_i & {12{m_enabled}};
  assign s_cand    = pending & mideleg_i & {12{s_enabled}};
  assign cand      = (m_cand != '0) ? m_cand : s_cand;

  logic       irq_valid_d;
  logic [4:0] irq_code_d;

  // Priority order of the privileged specification.
  always_comb begin
    irq_valid_d = 1'b1;
    if (cand[int'(IRQ_M_EXT)]) irq_code_d = IRQ_M_EXT;
    else if (cand[int'(IRQ_M_SOFT)]) irq_code_d = IRQ_M_SOFT;
    else if (cand[int'(IRQ_M_TIMER)]) irq_code_d = IRQ_M_TIMER;
    else if (cand[int'(IRQ_S_EXT)]) irq_code_d = IRQ_S_EXT;
    else if (cand[int'(IRQ_S_SOFT)]) irq_code_d = IRQ_S_SOFT;
    else if (cand[int'(IRQ_S_TIMER)]) irq_code_d = IRQ_S_TIMER;
    else begin
      irq_valid_d = 1'b0;
      irq_code_d  = '0;
    end
  end

  assign wake_comb_o = (pending != '0);

  // The bits of cand that are not interrupts.
  logic unused_cand;
  assign unused_cand = ^{cand[10], cand[8], cand[6], cand[4], cand[2], cand[0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_valid_o <= 1'b0;
      irq_code_o  <= '0;
      wake_o      <= 1'b0;
    end else begin
      irq_valid_o <= irq_valid_d;
      irq_code_o  <= irq_code_d;
      wake_o      <= wake_comb_o;
    end
  end

endmodule
