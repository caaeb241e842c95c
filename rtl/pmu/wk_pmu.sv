// wk_pmu: power controller (doc/pmu.rst). Owns every clock gate of the core, runs WFI light
// idle and the AMBA LPI Q-Channel. Runs on the free-running core clock.
// QREQn passes a two-stage synchronizer; QACCEPTn and QDENY are flops; QACTIVE is a flop ORed
// with the raw interrupt lines masked by their mie bits, the Debug Module's halt request and
// its system bus request, so it stays valid with the core clock stopped. A halt request wakes
// light idle like an interrupt; it and debug mode deny a quiesce request (doc/debug.rst). The
// system bus requester is held from the accept until QACCEPTn rises (pmu_biu_sba_hold_o, the
// QACCEPTn flop), and the sequencer accepts only in a cycle without a system bus request.
// Each gate's enable is computed in the cycle before the edge it opens (wk_clock_gate's latch
// is transparent while the clock is low). Fine-grained domains AND their unit's busy flag with
// the main enable; no gate is cascaded behind another.
// Latency: a wake opens the main gates in the same cycle; a request reaches the sequencer two
// cycles after QREQn falls.
module wk_pmu
  import wk_pkg::*;
#(
    parameter int unsigned IRQ_LINES = 4
) (
    input  logic                 clk_i,                  // free-running core clock
    input  logic                 rst_ni,                 // asynchronous reset, active low
    input  logic                 test_en_i,              // scan mode: every gate on
    // AMBA LPI Q-Channel, device side
    input  logic                 qreq_ni,                // asynchronous
    output logic                 qaccept_no,
    output logic                 qdeny_o,
    output logic                 qactive_o,
    // Interrupts
    input  logic [IRQ_LINES-1:0] irq_lines_i,            // raw lines {MEI, SEI, MTI, MSI}
    input  logic [IRQ_LINES-1:0] csr_pmu_irq_en_i,       // their mie bits, same order
    input  logic                 csr_pmu_wake_i,         // mip & mie non-zero, from flops
    // Debug
    input  logic                 dm_core_haltreq_i,      // halt request, a Debug Module flop
    input  logic                 csr_pmu_debug_mode_i,   // the hart is halted, from a flop
    input  logic                 dm_pmu_sba_valid_i,     // system bus request, a DM flop
    output logic                 pmu_biu_sba_hold_o,     // the bus interface grants it none
    // Drain state
    input  logic                 rob_pmu_wfi_idle_i,     // a WFI waits at the ROB head
    input  logic                 rob_pmu_empty_i,        // no op in the ROB
    input  logic                 isu_pmu_idle_i,         // no op in the issue queues
    input  logic                 exu_pmu_idle_i,         // no op in the execution units
    input  logic                 ifu_pmu_idle_i,         // no I-cache miss outstanding
    input  logic                 lsu_pmu_busy_i,         // an op or committed store in the LSU
    input  logic                 dc_pmu_busy_i,          // MSHR, write-back or clean busy
    input  logic                 biu_pmu_idle_i,         // no AXI transaction outstanding
    // Fine-grained units: high a cycle before work arrives, low when the unit is empty
    input  logic                 fpu_pmu_busy_i,
    input  logic                 pf_pmu_busy_i,
    input  logic                 mmu_pmu_busy_i,
    input  logic                 lsu_pmu_lsq_busy_i,
    // D-cache clean and dispatch stop
    output logic                 pmu_lsu_dclean_req_o,   // held until done
    input  logic                 lsu_pmu_dclean_done_i,
    output logic                 pmu_dis_stop_o,         // dispatch holds (quiesce)
    // Gated clocks
    output logic                 clk_fe_o,               // prediction unit, FTQ, fetch, decode
    output logic                 clk_be_o,               // rename to commit, CSR file
    output logic                 clk_mem_o,              // LSU pipeline, D-cache, TLBs
    output logic                 clk_fpu_o,
    output logic                 clk_pf_o,
    output logic                 clk_walk_o,
    output logic                 clk_lsq_o
);

  if (IRQ_LINES < 1) begin : g_bad_irq
    $error("wk_pmu: IRQ_LINES must be at least 1");
  end

  // ---- Request synchronizer (QREQn resets high: no request)
  logic qreq_n_sync;

  wk_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_qreq_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (qreq_ni),
      .q_o   (qreq_n_sync)
  );

  // ---- Sequencer
  logic main_en;
  logic active;
  logic core_idle;
  logic mem_quiet;

  assign core_idle = isu_pmu_idle_i && exu_pmu_idle_i;
  // A system bus request that waits for its grant counts as bus work: the sequencer never
  // accepts in the cycle it could be granted, so nothing reaches AXI after the accept.
  assign mem_quiet = !lsu_pmu_busy_i && !dc_pmu_busy_i && ifu_pmu_idle_i && biu_pmu_idle_i &&
      !dm_pmu_sba_valid_i && !fpu_pmu_busy_i && !pf_pmu_busy_i && !mmu_pmu_busy_i &&
      !lsu_pmu_lsq_busy_i;

  wk_pmu_seq u_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .qreq_n_i     (qreq_n_sync),
      .wake_i       (csr_pmu_wake_i || dm_core_haltreq_i),
      .halt_i       (csr_pmu_debug_mode_i || dm_core_haltreq_i),
      .wfi_idle_i   (rob_pmu_wfi_idle_i),
      .rob_empty_i  (rob_pmu_empty_i),
      .core_idle_i  (core_idle),
      .mem_quiet_i  (mem_quiet),
      .dclean_req_o (pmu_lsu_dclean_req_o),
      .dclean_done_i(lsu_pmu_dclean_done_i),
      .dis_stop_o   (pmu_dis_stop_o),
      .main_en_o    (main_en),
      .active_o     (active),
      .qaccept_no   (qaccept_no),
      .qdeny_o      (qdeny_o)
  );

  // ---- QACTIVE: valid with the core clock stopped (the sequencer's flop OR the raw lines OR
  // the halt request OR a waiting system bus request, both DM flops)
  assign qactive_o = active || ((irq_lines_i & csr_pmu_irq_en_i) != '0) || dm_core_haltreq_i ||
      dm_pmu_sba_valid_i;

  // ---- System bus hold: from the edge that drives QACCEPTn low to the one that drives it high
  // (STOPPED and EXIT); a request that waits meanwhile raises QACTIVE and is granted in RUN.
  assign pmu_biu_sba_hold_o = !qaccept_no;

  // ---- Enables (the bound checker reads them here)
  logic fpu_en;
  logic pf_en;
  logic walk_en;
  logic lsq_en;

  assign fpu_en  = main_en && fpu_pmu_busy_i;
  assign pf_en   = main_en && pf_pmu_busy_i;
  assign walk_en = main_en && mmu_pmu_busy_i;
  assign lsq_en  = main_en && lsu_pmu_lsq_busy_i;

  // ---- Gates: the front-end, back-end and memory domains share the main enable but have a
  // gate each, so each clock tree is balanced on its own. Every gate is also open while the
  // core is in reset: each gated register then sees clock edges during its reset, which a
  // synchronous-reset cell needs and which lets a simulator that starts with the reset low
  // apply every reset (the asynchronous reset itself needs no clock). The reset reaches the
  // gates through a flop that the reset sets asynchronously and the first edge after its
  // release clears, not through logic into the enable latches: the reset net, which fans out
  // to every register of the core, then ends at an asynchronous pin only. The gates stay open
  // for that first cycle after the release too.
  logic rst_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_open <= 1'b1;
    end else begin
      rst_open <= 1'b0;
    end
  end
  wk_clock_gate u_cg_fe (
      .clk_i    (clk_i),
      .en_i     (main_en || rst_open),
      .test_en_i(test_en_i),
      .clk_o    (clk_fe_o)
  );

  wk_clock_gate u_cg_be (
      .clk_i    (clk_i),
      .en_i     (main_en || rst_open),
      .test_en_i(test_en_i),
      .clk_o    (clk_be_o)
  );

  wk_clock_gate u_cg_mem (
      .clk_i    (clk_i),
      .en_i     (main_en || rst_open),
      .test_en_i(test_en_i),
      .clk_o    (clk_mem_o)
  );

  wk_clock_gate u_cg_fpu (
      .clk_i    (clk_i),
      .en_i     (fpu_en || rst_open),
      .test_en_i(test_en_i),
      .clk_o    (clk_fpu_o)
  );

  wk_clock_gate u_cg_pf (
      .clk_i    (clk_i),
      .en_i     (pf_en || rst_open),
      .test_en_i(test_en_i),
      .clk_o    (clk_pf_o)
  );

  wk_clock_gate u_cg_walk (
      .clk_i    (clk_i),
      .en_i     (walk_en || rst_open),
      .test_en_i(test_en_i),
      .clk_o    (clk_walk_o)
  );

  wk_clock_gate u_cg_lsq (
      .clk_i    (clk_i),
      .en_i     (lsq_en || rst_open),
      .test_en_i(test_en_i),
      .clk_o    (clk_lsq_o)
  );

endmodule
