// wk_core: top level of the Wicklow-CPU RV64GC core.
// Three clock domains: the core clock runs every unit and the Debug Module; the AXI clock runs
// only the AXI side of the bus interface's clock-domain crossing; the JTAG clock TCK only the
// debug transport module, whose DMI requests and responses cross through FIFOs. The core
// clock's three reset domains (core, bus interface, Debug Module) are asserted and released at
// core clock edges, at once only at power-on; the Debug Module has its own reset and can reset
// the hart. Interrupt and Q-Channel inputs are asynchronous and are synchronized inside. The
// AXI4 master is in the AXI clock domain. doc/integration.rst gives
// the port timing, the resets, the AXI ID map and the Q-Channel behaviour.
module wk_core
  import wk_pkg::*;
  import wk_mmu_pkg::*;
  import wk_dc_pkg::*;
  import wk_dbg_pkg::*;
(
    // Core clock domain
    input  logic         clk_core_i,       // core clock, 400 MHz
    // rst_core_ni is sampled as data, through synchronizers, into the core's reset and the
    // hart's reset state for the Debug Module (intended crossings, see the reset section)
    /* verilator lint_off SYNCASYNCNET */
    input  logic         rst_core_ni,      // core reset, active low, asynchronous
    /* verilator lint_on SYNCASYNCNET */
    // AXI clock domain
    input  logic         clk_axi_i,        // AXI clock, 200 MHz, asynchronous to the core clock
    // rst_axi_ni is sampled as data, through synchronizers, into the bus and core resets
    // (intended crossings, see the reset section)
    /* verilator lint_off SYNCASYNCNET */
    input  logic         rst_axi_ni,       // AXI reset, active low, asynchronous
    /* verilator lint_on SYNCASYNCNET */
    // Test
    input  logic         test_en_i,        // scan/test mode: gates transparent, reset bypass
    // Hart configuration, static while out of reset
    input  logic [ 63:0] hart_id_i,        // mhartid value
    input  logic [ 55:0] boot_addr_i,      // reset PC; the core starts in M mode, Bare
    // Interrupts: asynchronous, level, active high
    input  logic         irq_m_ext_i,      // machine external
    input  logic         irq_s_ext_i,      // supervisor external
    input  logic         irq_m_timer_i,    // machine timer
    input  logic         irq_m_soft_i,     // machine software
    input  logic [ 63:0] time_i,           // time CSR value, synchronous to the core clock
    output logic         bus_error_irq_o,  // imprecise write-error interrupt, core clock domain
    // AMBA LPI Q-Channel, device side, asynchronous
    input  logic         qreq_ni,          // quiesce request, active low
    output logic         qaccept_no,       // quiesce accepted, active low
    output logic         qdeny_o,          // quiesce denied
    output logic         qactive_o,        // core has work or a wake source is pending
    // JTAG debug port (IEEE 1149.1), TCK domain
    input  logic         tck_i,            // test clock, asynchronous to both other clocks
    input  logic         tms_i,            // test mode select, sampled on the rising TCK edge
    input  logic         tdi_i,            // test data in, sampled on the rising TCK edge
    input  logic         trst_ni,          // test reset, active low, asynchronous
    output logic         tdo_o,            // test data out, changes on the falling TCK edge
    output logic         tdo_en_o,         // tdo_o is driven (Shift-IR or Shift-DR)
    // Debug Module, core clock domain
    input  logic         rst_dm_ni,        // Debug Module reset, active low, asynchronous
    output logic         ndmreset_o,       // dmcontrol.ndmreset to the SoC, from a flop
    output logic         dmactive_o,       // dmcontrol.dmactive: keep the core clock running
    output logic         stoptime_o,       // debug mode with dcsr.stoptime: stop the SoC timer
    // AXI4 master write address channel
    output logic [  3:0] m_axi_awid,
    output logic [ 55:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic         m_axi_awlock,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic [  3:0] m_axi_awqos,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    // AXI4 master write data channel
    output logic [127:0] m_axi_wdata,
    output logic [ 15:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    // AXI4 master write response channel
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    // AXI4 master read address channel
    output logic [  3:0] m_axi_arid,
    output logic [ 55:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic         m_axi_arlock,
    output logic [  3:0] m_axi_arcache,
    output logic [  2:0] m_axi_arprot,
    output logic [  3:0] m_axi_arqos,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    // AXI4 master read data channel
    input  logic [  3:0] m_axi_rid,
    input  logic [127:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready
);

  // ==========================================================================================
  // Sizes
  // ==========================================================================================
  localparam int unsigned DW = wk_cfg_pkg::DECODE_W;
  localparam int unsigned CW = wk_cfg_pkg::COMMIT_W;
  localparam int unsigned ROB_CNT_W = $clog2(wk_cfg_pkg::ROB_ENTRIES + 1);
  localparam int unsigned CMT_CNT_W = $clog2(CW + 1);
  localparam int unsigned IQ_INT_CNT_W = $clog2(wk_cfg_pkg::IQ_INT_ENTRIES + 1);
  localparam int unsigned IQ_MEM_CNT_W = $clog2(wk_cfg_pkg::IQ_MEM_ENTRIES + 1);
  localparam int unsigned IQ_FP_CNT_W = $clog2(wk_cfg_pkg::IQ_FP_ENTRIES + 1);
  localparam int unsigned LQ_CNT_W = $clog2(wk_cfg_pkg::LQ_ENTRIES + 1);
  localparam int unsigned SQ_CNT_W = $clog2(wk_cfg_pkg::SQ_ENTRIES + 1);
  localparam int unsigned N_WALK = wk_cfg_pkg::WALKERS;
  localparam int unsigned MSHRS = wk_cfg_pkg::DCACHE_MSHRS;

  // ==========================================================================================
  // Resets: three reset domains on the core clock, asserted and released at core clock edges
  // (wk_rst_gen), and the AXI side of the crossing (doc/integration.rst, Resets)
  // ==========================================================================================
  // The core's reset state is sampled as data by the bus domain (u_core_biu_reset_sync) and the
  // Debug Module's (u_in_reset_sync) from the generator's flop (rst_core_state_n), not from
  // the reset net rst_n, whose whole load would lie on that path.
  logic rst_n;
  logic rst_axi_n;  // AXI side of the crossing: rst_axi_ni released in the AXI clock
  logic rst_dm_n;  // Debug Module reset domain
  logic rst_biu_n;  // bus reset domain: the bus interface and the crossing's core side
  logic rst_core_axi_n;  // core reset request: the core port or the AXI port
  logic rst_rcv_core_n;  // receivers of the core domain (bus domain, DM) not both in reset
  logic rst_rcv_biu_n;  // receivers of the bus domain (core domain, DM) not both in reset
  logic rst_rcv_dm_n;  // receivers of the DM (core domain, bus domain) not both in reset
  logic dm_core_reset;  // the Debug Module resets the hart (ndmreset or hartreset), a flop
  logic rst_core_dm_n;  // the hart's reset request or its reset, as data for the DM
  logic rst_core_state_n;  // the core reset generator's last flop: rst_n as data
  logic rst_biu_state_n;  // the bus reset generator's last flop: rst_biu_n as data (the DM)
  logic core_dm_in_reset;  // the hart is held in reset, synchronized for the Debug Module
  logic core_biu_reset;  // the core side is in reset, synchronized as data into the bus domain

  // Each domain's reset input is sampled as data and asserts the domain's reset at a clock
  // edge, so that no register of another domain that samples the domain's registers sees an
  // asynchronous change; only when every receiver of the domain is in reset as well (all
  // three ports low: power-on) does it assert at once. A bus reset implies the core's.
  assign rst_core_axi_n = rst_core_ni && rst_axi_ni;
  assign rst_rcv_core_n = rst_axi_ni || rst_dm_ni;
  assign rst_rcv_biu_n  = rst_core_ni || rst_dm_ni;
  assign rst_rcv_dm_n   = rst_core_ni || rst_axi_ni;

  // Core domain. The Debug Module's hart reset is a synchronous request (clr_i): rst_n falls
  // at the edge after the DM's flop rises and rises two edges after it falls. In scan mode the
  // DM's flop is part of a scan chain and must not reset the core.
  wk_rst_gen u_core_rst_gen (
      .clk_i       (clk_core_i),
      .rst_ni      (rst_core_axi_n),
      .rcv_rst_ni  (rst_rcv_core_n),
      .clr_i       (dm_core_reset && !test_en_i),
      .test_mode_i (test_en_i),
      .rst_no      (rst_n),
      .rst_state_no(rst_core_state_n)
  );

  // Debug Module: its own reset only; it keeps its state across the core's and the bus's
  // resets.
  wk_rst_gen u_dm_rst_gen (
      .clk_i       (clk_core_i),
      .rst_ni      (rst_dm_ni),
      .rcv_rst_ni  (rst_rcv_dm_n),
      .clr_i       (1'b0),
      .test_mode_i (test_en_i),
      .rst_no      (rst_dm_n),
      .rst_state_no()
  );

  // Bus domain: the bus interface, the core side of the AXI crossing and the DM's window
  // answers, reset by the AXI reset only. A reset of the core side alone (the port,
  // hartreset, ndmreset) leaves its record of outstanding transactions, its write engine and
  // the crossing running.
  wk_rst_gen u_biu_rst_gen (
      .clk_i       (clk_core_i),
      .rst_ni      (rst_axi_ni),
      .rcv_rst_ni  (rst_rcv_biu_n),
      .clr_i       (1'b0),
      .test_mode_i (test_en_i),
      .rst_no      (rst_biu_n),
      .rst_state_no(rst_biu_state_n)
  );

  // AXI side of the crossing: asserted with the port (the master's VALIDs are low while
  // ARESETn is low), released in the AXI clock.
  wk_rst_sync u_axi_rst_sync (
      .clk_i      (clk_axi_i),
      .rst_ni     (rst_axi_ni),
      .clr_i      (1'b0),
      .test_mode_i(test_en_i),
      .rst_no     (rst_axi_n)
  );

  // The hart's reset state for the DM: its reset request (the ports and the DM's hart reset)
  // or the core domain's reset itself, through a two-flop synchronizer, so the DM reads the
  // hart unavailable from two or three edges after the request, before the core enters
  // reset, until two edges after the core leaves it. It comes out of the DM's reset reading
  // "in reset" until it has sampled.
  assign rst_core_dm_n = rst_core_axi_n && rst_core_state_n && (test_en_i || !dm_core_reset);

  wk_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_in_reset_sync (
      .clk_i (clk_core_i),
      .rst_ni(rst_dm_n),
      .d_i   (!rst_core_dm_n),
      .q_o   (core_dm_in_reset)
  );

  // The core's reset reaches the bus domain only as data: the core reset generator's last flop
  // (rst_n outside scan mode), which stays low for at least two core edges after any
  // assertion, sampled by two flops of the bus domain (core_biu_reset reads "in reset" out of
  // the bus reset until it has sampled).
  wk_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_core_biu_reset_sync (
      .clk_i (clk_core_i),
      .rst_ni(rst_biu_n),
      .d_i   (!rst_core_state_n),
      .q_o   (core_biu_reset)
  );

  // ==========================================================================================
  // Clocks: the power controller gates every unit but itself, the interrupt synchronizers, the
  // bus interface and the core side of the AXI crossing (doc/pmu.rst)
  // ==========================================================================================
  logic clk_fe;  // prediction unit, FTQ, fetch unit, decode
  logic clk_be;  // rename, dispatch, issue, execution, ROB and CSR file
  logic clk_mem;  // LSU pipeline, D-cache
  logic clk_fpu;  // FPU
  logic clk_pf;  // L1-BTB prefetcher: trigger generator, chain table, queue, engine
  logic clk_walk;  // page-table walkers
  logic clk_lsq;  // load and store queues

  // Power controller
  logic pmu_dis_stop;
  logic pmu_lsu_dclean_req;
  logic rob_pmu_wfi_idle;
  logic csr_pmu_wake;
  logic [3:0] csr_pmu_irq_en;
  logic fpu_pmu_busy;
  logic pf_pmu_busy;
  logic mmu_pmu_busy;
  logic lsu_pmu_lsq_busy;

  // Hart control between the Debug Module and the core (doc/debug.rst): the DM's halt
  // requests into the CSR/commit unit and the power controller; the CSR file's stoptime flop
  // out to stoptime_o.
  logic dm_core_haltreq;  // halt request, a Debug Module flop
  logic dm_core_resethaltreq;  // halt before the first instruction after reset
  logic stoptime;  // debug mode with dcsr.stoptime, a flop of the CSR file

  // ==========================================================================================
  // Signals between units
  // ==========================================================================================
  // Recovery and state broadcasts
  wk_flush_t rob_flush;
  wk_br_update_t exu_br_update;
  wk_csr_state_t csr_state;
  wk_dbg_pkg::wk_trig_cfgs_t csr_trig_cfg;  // trigger settings

  // Prediction unit and FTQ
  logic bpu_ftq_enq_valid;
  wk_bpu_pkg::wk_bpu_pred_t bpu_ftq_enq;
  logic ftq_bpu_enq_ready;
  wk_ftq_idx_t ftq_bpu_enq_idx;
  wk_bpu_pkg::wk_bpu_ovr_t bpu_ftq_ovr;
  wk_bpu_pkg::wk_bpu_redirect_t ftq_bpu_redirect;
  wk_bpu_pkg::wk_bpu_fix_t ftq_bpu_fix;
  logic ftq_bpu_train_valid;
  wk_bpu_pkg::wk_bpu_train_t ftq_bpu_train;
  logic bpu_ftq_train_ready;
  wk_events_t bpu_evt;
  // Prediction unit and L1-BTB prefetcher
  wk_vaddr_t bpu_pf_probe_pc;
  wk_bpu_pkg::wk_bpu_pf_probe_t pf_bpu_probe;
  wk_bpu_pkg::wk_bpu_pf_chk_t bpu_pf_chk;
  wk_bpu_pkg::wk_bpu_pf_late_t pf_bpu_chk;
  wk_bpu_pkg::wk_bpu_pf_trig_t bpu_pf_trig;
  wk_bpu_pkg::wk_bpu_pf_l1wr_t bpu_pf_l1_wr;
  wk_bpu_pkg::wk_bpu_pf_l2req_t pf_bpu_l2_req;
  logic bpu_pf_l2_gnt;
  wk_bpu_pkg::wk_bpu_pf_l2rsp_t bpu_pf_l2_rsp;
  wk_bpu_pkg::wk_bpu_pf_l2req_t pf_bpu_l3_req;
  logic bpu_pf_l3_gnt;
  wk_bpu_pkg::wk_bpu_pf_l2rsp_t bpu_pf_l3_rsp;
  wk_events_t btbpf_evt;

  // FTQ and fetch unit
  logic ftq_ifu_fetch_valid;
  wk_fetch_req_t ftq_ifu_fetch;
  logic ifu_ftq_fetch_ready;
  logic ftq_ifu_squash;
  wk_ftq_idx_t ftq_ifu_squash_idx;
  logic ftq_ifu_pf_valid;
  wk_prefetch_req_t ftq_ifu_pf;
  logic ifu_ftq_pf_ready;
  wk_resteer_t ifu_ftq_resteer;
  logic ifu_ftq_resteer_rvc;
  wk_events_t ifu_evt;
  logic ifu_pmu_idle;

  // Branch unit and ROB reads of the FTQ
  wk_ftq_idx_t exu_ftq_rd_idx;
  wk_vaddr_t ftq_exu_rd_start_pc;
  logic ftq_exu_rd_pred_taken;
  wk_fetch_off_t ftq_exu_rd_br_off;
  wk_vaddr_t ftq_exu_rd_pred_target;
  wk_ftq_commit_t rob_ftq_commit;
  wk_ftq_idx_t rob_ftq_rd_idx;
  wk_vaddr_t ftq_rob_rd_pc;

  // Fetch unit to decode
  logic [DW-1:0] ifu_dec_valid;
  wk_fetch_insn_t [DW-1:0] ifu_dec_insn;
  logic dec_ifu_ready;
  wk_ftq_idx_t ifu_dec_ftq_next;

  // Decode, rename, dispatch
  logic [DW-1:0] dec_ren_valid;
  wk_uop_t [DW-1:0] dec_ren_uop;
  logic ren_dec_ready;
  logic [DW-1:0] ren_dis_valid;
  wk_uop_t [DW-1:0] ren_dis_uop;
  logic dis_ren_ready;
  wk_commit_t [CW-1:0] rob_ren_commit;

  // Dispatch allocation
  wk_rob_ptr_t rob_dis_tail;
  logic [ROB_CNT_W-1:0] rob_dis_free;
  logic rob_dis_empty;
  logic [DW-1:0] dis_rob_valid;
  wk_uop_t [DW-1:0] dis_rob_uop;
  logic [IQ_INT_CNT_W-1:0] isu_dis_free_int;
  logic [IQ_MEM_CNT_W-1:0] isu_dis_free_mem;
  logic [IQ_FP_CNT_W-1:0] isu_dis_free_fp;
  logic [DW-1:0] dis_isu_valid;
  wk_uop_t [DW-1:0] dis_isu_uop;
  wk_lq_ptr_t lsu_dis_lq_tail;
  wk_sq_ptr_t lsu_dis_sq_tail;
  logic [LQ_CNT_W-1:0] lsu_dis_lq_free;
  logic [SQ_CNT_W-1:0] lsu_dis_sq_free;
  logic [DW-1:0] dis_lsu_valid;
  wk_uop_t [DW-1:0] dis_lsu_uop;

  // Issue and execution
  wk_exec_req_t [2:0] isu_exu_req;
  logic isu_exu_bru_rr_valid;
  wk_ftq_idx_t isu_exu_bru_rr_ftq_idx;
  logic exu_isu_div_busy;
  logic exu_isu_div_req;
  logic isu_exu_div_gnt;
  wk_wakeup_t exu_isu_div_wakeup;
  wk_wb_t [2:0] exu_isu_wb;
  wk_complete_t [2:0] exu_rob_complete;
  wk_csr_req_t exu_csr_req;
  wk_csr_rsp_t csr_exu_rsp;
  logic isu_evt_load_replay;
  logic isu_pmu_idle;
  logic exu_pmu_idle;

  // FPU
  wk_exec_req_t isu_fpu_req;
  logic isu_fpu_rr_valid;
  logic fpu_isu_fmisc_block;
  logic fpu_isu_fdiv_wait;
  logic fpu_isu_fdiv_busy;
  wk_wb_t fpu_isu_wb;
  wk_wakeup_t fpu_isu_wakeup;
  wk_complete_t fpu_rob_complete;

  // Load-store unit
  wk_exec_req_t isu_lsu_req;
  wk_std_t isu_lsu_std;
  wk_wb_t lsu_isu_wb;
  wk_load_spec_t lsu_isu_load_spec;
  wk_wakeup_t lsu_isu_wakeup;
  wk_complete_t [1:0] lsu_rob_complete;
  logic [CMT_CNT_W-1:0] rob_lsu_commit_loads;
  logic [CMT_CNT_W-1:0] rob_lsu_commit_stores;
  wk_rob_ptr_t rob_lsu_head;
  logic rob_lsu_head_valid;
  logic lsu_rob_sq_empty;
  logic rob_lsu_dclean_req;
  logic lsu_rob_dclean_done;
  logic lsu_rob_replay_valid;
  wk_rob_ptr_t lsu_rob_replay_ptr;
  logic lsu_csr_buserr_valid;
  wk_paddr_t lsu_csr_buserr_addr;
  logic lsu_pmu_dclean_done;
  logic lsu_pmu_busy;
  logic lsu_pmu_lq_sq_busy;

  // LSU and D-cache
  logic lsu_dc_req_valid;
  wk_dc_pkg::wk_dc_req_t lsu_dc_req;
  logic lsu_dc_req_gnt;
  wk_paddr_t lsu_dc_paddr_m2;
  logic lsu_dc_kill_m2;
  wk_dc_pkg::wk_dc_rsp_t dc_lsu_rsp_m3;
  logic [63:0] dc_lsu_rdata_m3;
  logic [63:0] dc_lsu_fbdata_m3;
  logic dc_lsu_preempt_m2;
  wk_dc_pkg::wk_dc_done_t dc_lsu_done;
  wk_dc_pkg::wk_dc_fill_t dc_lsu_fill;
  logic [MSHRS-1:0] dc_lsu_mshr_free;
  logic [MSHRS-1:0] dc_lsu_mshr_err;
  logic dc_lsu_mshr_avail;
  logic lsu_dc_clean_req;
  logic dc_lsu_clean_done;
  wk_events_t dc_evt;
  wk_evt_count_t dc_occ;  // busy read MSHRs of the D-cache, for EVT_DC_MSHR_OCC
  logic dc_pmu_busy;

  // Bus interface
  logic ic_biu_rd_valid;
  logic biu_ic_rd_ready;
  wk_line_rd_req_t ic_biu_rd_req;
  logic biu_ic_rd_valid;
  wk_line_rd_beat_t biu_ic_rd_beat;
  logic dc_biu_rd_valid;
  logic biu_dc_rd_ready;
  wk_line_rd_req_t dc_biu_rd_req;
  logic biu_dc_rd_valid;
  wk_line_rd_beat_t biu_dc_rd_beat;
  logic dc_biu_wr_valid;
  logic biu_dc_wr_ready;
  wk_line_wr_req_t dc_biu_wr_req;
  logic biu_dc_wr_valid;
  wk_line_wr_rsp_t biu_dc_wr_rsp;
  logic dc_biu_dev_valid;
  logic biu_dc_dev_ready;
  wk_dev_req_t dc_biu_dev_req;
  logic biu_dc_dev_valid;
  wk_dev_rsp_t biu_dc_dev_rsp;
  // MMU
  wk_tlb_req_t [1:0] ifu_mmu_itlb_req;
  wk_tlb_rsp_t [1:0] mmu_ifu_itlb_rsp;
  wk_fetch_pmp_t mmu_ifu_itlb_pmp;
  wk_tlb_req_t lsu_mmu_dtlb_req;
  logic lsu_mmu_dtlb_oldest;
  wk_tlb_rsp_t mmu_lsu_dtlb_rsp;
  logic mmu_lsu_dtlb_wake;
  logic lsu_mmu_sfence_valid;
  wk_sfence_t lsu_mmu_sfence;
  logic rob_mmu_sfence;
  logic [wk_cfg_pkg::PMP_REGIONS-1:0][7:0] csr_mmu_pmp_cfg;
  logic [wk_cfg_pkg::PMP_REGIONS-1:0][PMP_WORD_W-1:0] csr_mmu_pmp_addr;
  wk_events_t mmu_evt;
  logic csr_mmu_adue;
  logic mmu_dc_walk_valid;
  wk_dcw_req_t mmu_dc_walk_req;
  logic dc_mmu_walk_ready;
  wk_dcw_rsp_t [DCW_N-1:0] dc_mmu_walk_rsp;
  logic dc_mmu_walk_wake;
  logic [N_WALK-1:0] mmu_biu_walk_valid;
  logic [N_WALK-1:0] biu_mmu_walk_ready;
  wk_paddr_t [N_WALK-1:0] mmu_biu_walk_paddr;
  logic [N_WALK-1:0] biu_mmu_walk_valid;
  wk_dev_rsp_t [N_WALK-1:0] biu_mmu_walk_rsp;
  logic biu_csr_buserr_valid;
  logic [1:0] biu_csr_buserr_resp;
  logic [AXI_ID_W-1:0] biu_csr_buserr_id;
  wk_paddr_t biu_csr_buserr_addr;
  logic biu_pmu_idle;
  logic biu_axi_aw_valid;
  logic axi_biu_aw_ready;
  wk_axi_ax_t biu_axi_aw;
  logic biu_axi_w_valid;
  logic axi_biu_w_ready;
  wk_axi_w_t biu_axi_w;
  logic axi_biu_b_valid;
  logic biu_axi_b_ready;
  wk_axi_b_t axi_biu_b;
  logic biu_axi_ar_valid;
  logic axi_biu_ar_ready;
  wk_axi_ax_t biu_axi_ar;
  logic axi_biu_r_valid;
  logic biu_axi_r_ready;
  wk_axi_r_t axi_biu_r;

  // Debug: DMI between the transport and the Debug Module, the window and the system bus
  // access between the Debug Module and the bus interface, hart control
  logic dtm_dm_dmi_req_valid;
  logic dm_dtm_dmi_req_ready;
  wk_dmi_req_t dtm_dm_dmi_req;
  logic dm_dtm_dmi_rsp_valid;
  logic dtm_dm_dmi_rsp_ready;
  wk_dmi_rsp_t dm_dtm_dmi_rsp;
  logic biu_dm_win_dev_valid;
  logic dm_biu_win_dev_ready;
  wk_dev_req_t biu_dm_win_dev_req;
  logic dm_biu_win_dev_rsp_valid;
  wk_dev_rsp_t dm_biu_win_dev_rsp;
  logic biu_dm_win_line_valid;
  logic dm_biu_win_line_ready;
  wk_line_rd_req_t biu_dm_win_line_req;
  logic dm_biu_win_line_beat_valid;
  wk_line_rd_beat_t dm_biu_win_line_beat;
  logic dm_biu_sba_valid;
  logic biu_dm_sba_ready;
  wk_dev_req_t dm_biu_sba_req;
  logic biu_dm_sba_valid;
  wk_sba_rsp_t biu_dm_sba_rsp;
  logic pmu_biu_sba_hold;

  // Performance events: each unit drives its own bits
  wk_events_t core_events;
  logic lsu_evt_order_replay;
  wk_events_t lsu_evt;

  always_comb begin : p_events
    core_events = bpu_evt | btbpf_evt | ifu_evt | dc_evt | mmu_evt | lsu_evt;
    core_events[int'(EVT_BR_MISPREDICT)] = exu_br_update.valid && exu_br_update.mispredict;
    core_events[int'(EVT_RESTEER)] = ifu_ftq_resteer.valid;
    core_events[int'(EVT_LOAD_REPLAY)] = isu_evt_load_replay;
    core_events[int'(EVT_ORDER_REPLAY)] = lsu_evt_order_replay;
  end

  // ==========================================================================================
  // Front end: prediction unit, FTQ, fetch unit
  // ==========================================================================================
  wk_bpu u_bpu (
      .clk_i                (clk_fe),
      .rst_ni               (rst_n),
      .boot_pc_i            ({8'b0, boot_addr_i}),
      .tage_en_i            (csr_state.wkctrl[WKCTRL_TAGE_BIT]),
      .ittage_en_i          (csr_state.wkctrl[WKCTRL_ITTAGE_BIT]),
      .l3_en_i              (csr_state.wkctrl[WKCTRL_L3BTB_BIT]),
      .bpu_ftq_enq_valid_o  (bpu_ftq_enq_valid),
      .bpu_ftq_enq_o        (bpu_ftq_enq),
      .ftq_bpu_enq_ready_i  (ftq_bpu_enq_ready),
      .ftq_bpu_enq_idx_i    (ftq_bpu_enq_idx),
      .bpu_ftq_ovr_o        (bpu_ftq_ovr),
      .ftq_bpu_redirect_i   (ftq_bpu_redirect),
      .ftq_bpu_fix_i        (ftq_bpu_fix),
      .ftq_bpu_train_valid_i(ftq_bpu_train_valid),
      .ftq_bpu_train_i      (ftq_bpu_train),
      .bpu_ftq_train_ready_o(bpu_ftq_train_ready),
      .bpu_pf_probe_pc_o    (bpu_pf_probe_pc),
      .pf_bpu_probe_i       (pf_bpu_probe),
      .bpu_pf_chk_o         (bpu_pf_chk),
      .pf_bpu_chk_i         (pf_bpu_chk),
      .bpu_pf_trig_o        (bpu_pf_trig),
      .bpu_pf_l1_wr_o       (bpu_pf_l1_wr),
      .pf_bpu_l2_req_i      (pf_bpu_l2_req),
      .bpu_pf_l2_gnt_o      (bpu_pf_l2_gnt),
      .bpu_pf_l2_rsp_o      (bpu_pf_l2_rsp),
      .pf_bpu_l3_req_i      (pf_bpu_l3_req),
      .bpu_pf_l3_gnt_o      (bpu_pf_l3_gnt),
      .bpu_pf_l3_rsp_o      (bpu_pf_l3_rsp),
      .bpu_evt_o            (bpu_evt)
  );

  wk_btbpf u_btbpf (
      .clk_i            (clk_fe),
      .clk_pf_i         (clk_pf),
      .rst_ni           (rst_n),
      .csr_pf_enable_i  (csr_state.wkctrl[WKCTRL_BTB_PREFETCH_BIT]),
      .csr_l3_enable_i  (csr_state.wkctrl[WKCTRL_L3BTB_BIT]),
      .csr_supp_enable_i(csr_state.wkctrl[WKCTRL_PF_SUPPRESS_BIT]),
      .rob_flush_i      (rob_flush),
      .bpu_pf_probe_pc_i(bpu_pf_probe_pc),
      .pf_bpu_probe_o   (pf_bpu_probe),
      .bpu_pf_chk_i     (bpu_pf_chk),
      .pf_bpu_chk_o     (pf_bpu_chk),
      .bpu_pf_trig_i    (bpu_pf_trig),
      .bpu_pf_l1_wr_i   (bpu_pf_l1_wr),
      .pf_bpu_l2_req_o  (pf_bpu_l2_req),
      .bpu_pf_l2_gnt_i  (bpu_pf_l2_gnt),
      .bpu_pf_l2_rsp_i  (bpu_pf_l2_rsp),
      .pf_bpu_l3_req_o  (pf_bpu_l3_req),
      .bpu_pf_l3_gnt_i  (bpu_pf_l3_gnt),
      .bpu_pf_l3_rsp_i  (bpu_pf_l3_rsp),
      .pf_pmu_busy_o    (pf_pmu_busy),
      .pf_evt_o         (btbpf_evt)
  );

  wk_ftq u_ftq (
      .clk_i                   (clk_fe),
      .rst_ni                  (rst_n),
      .bpu_ftq_enq_valid_i     (bpu_ftq_enq_valid),
      .bpu_ftq_enq_i           (bpu_ftq_enq),
      .ftq_bpu_enq_ready_o     (ftq_bpu_enq_ready),
      .ftq_bpu_enq_idx_o       (ftq_bpu_enq_idx),
      .bpu_ftq_ovr_i           (bpu_ftq_ovr),
      .ftq_bpu_redirect_o      (ftq_bpu_redirect),
      .ftq_bpu_fix_o           (ftq_bpu_fix),
      .ftq_bpu_train_valid_o   (ftq_bpu_train_valid),
      .ftq_bpu_train_o         (ftq_bpu_train),
      .bpu_ftq_train_ready_i   (bpu_ftq_train_ready),
      .ftq_ifu_fetch_valid_o   (ftq_ifu_fetch_valid),
      .ftq_ifu_fetch_o         (ftq_ifu_fetch),
      .ifu_ftq_fetch_ready_i   (ifu_ftq_fetch_ready),
      .ftq_ifu_squash_o        (ftq_ifu_squash),
      .ftq_ifu_squash_idx_o    (ftq_ifu_squash_idx),
      .ftq_ifu_pf_valid_o      (ftq_ifu_pf_valid),
      .ftq_ifu_pf_o            (ftq_ifu_pf),
      .ifu_ftq_pf_ready_i      (ifu_ftq_pf_ready),
      .ifu_ftq_resteer_i       (ifu_ftq_resteer),
      .ifu_ftq_resteer_rvc_i   (ifu_ftq_resteer_rvc),
      .exu_br_update_i         (exu_br_update),
      .exu_ftq_rd_idx_i        (exu_ftq_rd_idx),
      .ftq_exu_rd_start_pc_o   (ftq_exu_rd_start_pc),
      .ftq_exu_rd_pred_taken_o (ftq_exu_rd_pred_taken),
      .ftq_exu_rd_br_off_o     (ftq_exu_rd_br_off),
      .ftq_exu_rd_pred_target_o(ftq_exu_rd_pred_target),
      .rob_ftq_commit_i        (rob_ftq_commit),
      .rob_ftq_rd_idx_i        (rob_ftq_rd_idx),
      .ftq_rob_rd_pc_o         (ftq_rob_rd_pc),
      .rob_flush_i             (rob_flush)
  );

  wk_ifu u_ifu (
      .clk_i                 (clk_fe),
      .rst_ni                (rst_n),
      .csr_state_i           (csr_state),
      .ftq_ifu_req_valid_i   (ftq_ifu_fetch_valid),
      .ftq_ifu_req_i         (ftq_ifu_fetch),
      .ifu_ftq_req_ready_o   (ifu_ftq_fetch_ready),
      .ftq_ifu_pf_valid_i    (ftq_ifu_pf_valid),
      .ftq_ifu_pf_i          (ftq_ifu_pf),
      .ifu_ftq_pf_ready_o    (ifu_ftq_pf_ready),
      .ifu_mmu_itlb_req_o    (ifu_mmu_itlb_req),
      .mmu_ifu_itlb_rsp_i    (mmu_ifu_itlb_rsp),
      .mmu_ifu_itlb_pmp_i    (mmu_ifu_itlb_pmp),
      .ftq_ifu_squash_valid_i(ftq_ifu_squash),
      .ftq_ifu_squash_idx_i  (ftq_ifu_squash_idx),
      .ifu_ftq_resteer_o     (ifu_ftq_resteer),
      .ifu_ftq_resteer_rvc_o (ifu_ftq_resteer_rvc),
      .rob_flush_i           (rob_flush),
      .exu_br_update_i       (exu_br_update),
      .ifu_dec_valid_o       (ifu_dec_valid),
      .ifu_dec_insn_o        (ifu_dec_insn),
      .dec_ifu_ready_i       (dec_ifu_ready),
      .ifu_dec_ftq_next_o    (ifu_dec_ftq_next),
      .rob_ic_inval_req_i    (1'b0),
      .ic_rob_inval_done_o   (),
      .ic_biu_rd_valid_o     (ic_biu_rd_valid),
      .biu_ic_rd_ready_i     (biu_ic_rd_ready),
      .ic_biu_rd_req_o       (ic_biu_rd_req),
      .biu_ic_rd_valid_i     (biu_ic_rd_valid),
      .biu_ic_rd_beat_i      (biu_ic_rd_beat),
      .ifu_evt_o             (ifu_evt),
      .ifu_pmu_idle_o        (ifu_pmu_idle)
  );

  // ==========================================================================================
  // Decode, rename, dispatch
  // ==========================================================================================
  wk_decode #(
      .FPU_PRESENT(1'b1)
  ) u_decode (
      .clk_i                 (clk_fe),
      .rst_ni                (rst_n),
      .ifu_dec_valid_i       (ifu_dec_valid),
      .ifu_dec_insn_i        (ifu_dec_insn),
      .dec_ifu_ready_o       (dec_ifu_ready),
      .ifu_dec_ftq_next_i    (ifu_dec_ftq_next),
      .ftq_ifu_squash_valid_i(ftq_ifu_squash),
      .ftq_ifu_squash_idx_i  (ftq_ifu_squash_idx),
      .csr_state_i           (csr_state),
      .csr_trig_cfg_i        (csr_trig_cfg),
      .rob_flush_i           (rob_flush),
      .exu_br_update_i       (exu_br_update),
      .dec_ren_valid_o       (dec_ren_valid),
      .dec_ren_uop_o         (dec_ren_uop),
      .ren_dec_ready_i       (ren_dec_ready)
  );

  wk_rename u_rename (
      .clk_i           (clk_be),
      .rst_ni          (rst_n),
      .dec_ren_valid_i (dec_ren_valid),
      .dec_ren_uop_i   (dec_ren_uop),
      .ren_dec_ready_o (ren_dec_ready),
      .ren_dis_valid_o (ren_dis_valid),
      .ren_dis_uop_o   (ren_dis_uop),
      .dis_ren_ready_i (dis_ren_ready),
      .exu_br_update_i (exu_br_update),
      .rob_flush_i     (rob_flush),
      .rob_ren_commit_i(rob_ren_commit)
  );

  wk_dispatch u_dispatch (
      .clk_i             (clk_be),
      .rst_ni            (rst_n),
      .ren_dis_valid_i   (ren_dis_valid),
      .ren_dis_uop_i     (ren_dis_uop),
      .dis_ren_ready_o   (dis_ren_ready),
      .rob_dis_tail_i    (rob_dis_tail),
      .rob_dis_free_i    (rob_dis_free),
      .rob_dis_empty_i   (rob_dis_empty),
      .dis_rob_valid_o   (dis_rob_valid),
      .dis_rob_uop_o     (dis_rob_uop),
      .isu_dis_free_int_i(isu_dis_free_int),
      .isu_dis_free_mem_i(isu_dis_free_mem),
      .isu_dis_free_fp_i (isu_dis_free_fp),
      .dis_isu_valid_o   (dis_isu_valid),
      .dis_isu_uop_o     (dis_isu_uop),
      .lsu_dis_lq_tail_i (lsu_dis_lq_tail),
      .lsu_dis_sq_tail_i (lsu_dis_sq_tail),
      .lsu_dis_lq_free_i (lsu_dis_lq_free),
      .lsu_dis_sq_free_i (lsu_dis_sq_free),
      .dis_lsu_valid_o   (dis_lsu_valid),
      .dis_lsu_uop_o     (dis_lsu_uop),
      .exu_br_update_i   (exu_br_update),
      .rob_flush_i       (rob_flush),
      .pmu_dis_stop_i    (pmu_dis_stop)
  );

  // ==========================================================================================
  // Issue and execution
  // ==========================================================================================
  wk_isu u_isu (
      .clk_i                   (clk_be),
      .rst_ni                  (rst_n),
      .dis_isu_valid_i         (dis_isu_valid),
      .dis_isu_uop_i           (dis_isu_uop),
      .isu_dis_free_int_o      (isu_dis_free_int),
      .isu_dis_free_mem_o      (isu_dis_free_mem),
      .isu_dis_free_fp_o       (isu_dis_free_fp),
      .exu_br_update_i         (exu_br_update),
      .rob_flush_i             (rob_flush),
      .rob_isu_head_i          (rob_lsu_head),
      .isu_exu_req_o           (isu_exu_req),
      .isu_exu_bru_rr_valid_o  (isu_exu_bru_rr_valid),
      .isu_exu_bru_rr_ftq_idx_o(isu_exu_bru_rr_ftq_idx),
      .exu_isu_div_busy_i      (exu_isu_div_busy),
      .exu_isu_div_req_i       (exu_isu_div_req),
      .isu_exu_div_gnt_o       (isu_exu_div_gnt),
      .exu_isu_div_wakeup_i    (exu_isu_div_wakeup),
      .isu_lsu_req_o           (isu_lsu_req),
      .isu_lsu_std_o           (isu_lsu_std),
      .lsu_isu_load_spec_i     (lsu_isu_load_spec),
      .lsu_isu_wakeup_i        (lsu_isu_wakeup),
      .isu_fpu_req_o           (isu_fpu_req),
      .isu_fpu_rr_valid_o      (isu_fpu_rr_valid),
      .fpu_isu_fmisc_block_i   (fpu_isu_fmisc_block),
      .fpu_isu_fdiv_wait_i     (fpu_isu_fdiv_wait),
      .fpu_isu_fdiv_busy_i     (fpu_isu_fdiv_busy),
      .fpu_isu_wakeup_i        (fpu_isu_wakeup),
      .exu_isu_wb_i            (exu_isu_wb),
      .lsu_isu_wb_i            (lsu_isu_wb),
      .fpu_isu_wb_i            (fpu_isu_wb),
      .isu_evt_load_replay_o   (isu_evt_load_replay),
      .isu_pmu_idle_o          (isu_pmu_idle)
  );

  wk_exu u_exu (
      .clk_i                   (clk_be),
      .rst_ni                  (rst_n),
      .isu_exu_req_i           (isu_exu_req),
      .isu_exu_bru_rr_valid_i  (isu_exu_bru_rr_valid),
      .isu_exu_bru_rr_ftq_idx_i(isu_exu_bru_rr_ftq_idx),
      .exu_ftq_rd_idx_o        (exu_ftq_rd_idx),
      .ftq_exu_rd_start_pc_i   (ftq_exu_rd_start_pc),
      .ftq_exu_rd_pred_taken_i (ftq_exu_rd_pred_taken),
      .ftq_exu_rd_br_off_i     (ftq_exu_rd_br_off),
      .ftq_exu_rd_pred_target_i(ftq_exu_rd_pred_target),
      .exu_isu_div_busy_o      (exu_isu_div_busy),
      .exu_isu_div_req_o       (exu_isu_div_req),
      .isu_exu_div_gnt_i       (isu_exu_div_gnt),
      .exu_isu_div_wakeup_o    (exu_isu_div_wakeup),
      .exu_csr_req_o           (exu_csr_req),
      .csr_exu_rsp_i           (csr_exu_rsp),
      .exu_isu_wb_o            (exu_isu_wb),
      .exu_rob_complete_o      (exu_rob_complete),
      .exu_br_update_o         (exu_br_update),
      .rob_flush_i             (rob_flush),
      .exu_pmu_idle_o          (exu_pmu_idle)
  );

  wk_fpu u_fpu (
      .clk_i                (clk_fpu),
      .rst_ni               (rst_n),
      .isu_fpu_req_i        (isu_fpu_req),
      .isu_fpu_rr_valid_i   (isu_fpu_rr_valid),
      .fpu_isu_fmisc_block_o(fpu_isu_fmisc_block),
      .fpu_isu_fdiv_wait_o  (fpu_isu_fdiv_wait),
      .fpu_isu_fdiv_busy_o  (fpu_isu_fdiv_busy),
      .exu_br_update_i      (exu_br_update),
      .rob_flush_i          (rob_flush),
      .csr_fpu_frm_i        (csr_state.frm),
      .csr_fpu_fs_on_i      (csr_state.fs != 2'b00),
      .fpu_isu_wakeup_o     (fpu_isu_wakeup),
      .fpu_isu_wb_o         (fpu_isu_wb),
      .fpu_rob_complete_o   (fpu_rob_complete),
      .fpu_pmu_busy_o       (fpu_pmu_busy)
  );

  // ==========================================================================================
  // Memory: load-store unit, D-cache
  // ==========================================================================================
  wk_lsu u_lsu (
      .clk_i                  (clk_mem),
      .clk_lsq_i              (clk_lsq),
      .rst_ni                 (rst_n),
      .dis_lsu_valid_i        (dis_lsu_valid),
      .dis_lsu_uop_i          (dis_lsu_uop),
      .lsu_dis_lq_tail_o      (lsu_dis_lq_tail),
      .lsu_dis_sq_tail_o      (lsu_dis_sq_tail),
      .lsu_dis_lq_free_o      (lsu_dis_lq_free),
      .lsu_dis_sq_free_o      (lsu_dis_sq_free),
      .isu_lsu_req_i          (isu_lsu_req),
      .isu_lsu_std_i          (isu_lsu_std),
      .lsu_isu_wb_o           (lsu_isu_wb),
      .lsu_isu_load_spec_o    (lsu_isu_load_spec),
      .lsu_isu_wakeup_o       (lsu_isu_wakeup),
      .lsu_rob_complete_o     (lsu_rob_complete),
      .rob_lsu_commit_loads_i (rob_lsu_commit_loads),
      .rob_lsu_commit_stores_i(rob_lsu_commit_stores),
      .rob_lsu_head_i         (rob_lsu_head),
      .rob_lsu_head_valid_i   (rob_lsu_head_valid),
      .lsu_rob_sq_empty_o     (lsu_rob_sq_empty),
      .rob_lsu_dclean_req_i   (rob_lsu_dclean_req),
      .lsu_rob_dclean_done_o  (lsu_rob_dclean_done),
      .lsu_rob_replay_valid_o (lsu_rob_replay_valid),
      .lsu_rob_replay_ptr_o   (lsu_rob_replay_ptr),
      .lsu_evt_order_replay_o (lsu_evt_order_replay),
      .lsu_csr_events_o       (lsu_evt),
      .lsu_csr_buserr_valid_o (lsu_csr_buserr_valid),
      .lsu_csr_buserr_addr_o  (lsu_csr_buserr_addr),
      .exu_br_update_i        (exu_br_update),
      .rob_flush_i            (rob_flush),
      .csr_lsu_state_i        (csr_state),
      .csr_lsu_trig_cfg_i     (csr_trig_cfg),
      .pmu_lsu_dclean_req_i   (pmu_lsu_dclean_req),
      .lsu_pmu_dclean_done_o  (lsu_pmu_dclean_done),
      .lsu_pmu_busy_o         (lsu_pmu_busy),
      .lsu_mmu_dtlb_req_o     (lsu_mmu_dtlb_req),
      .lsu_mmu_dtlb_oldest_o  (lsu_mmu_dtlb_oldest),
      .mmu_lsu_dtlb_rsp_i     (mmu_lsu_dtlb_rsp),
      .mmu_lsu_dtlb_wake_i    (mmu_lsu_dtlb_wake),
      .csr_lsu_adue_i         (csr_mmu_adue),
      .lsu_mmu_sfence_valid_o (lsu_mmu_sfence_valid),
      .lsu_mmu_sfence_o       (lsu_mmu_sfence),
      .lsu_pmu_lsq_busy_o     (lsu_pmu_lq_sq_busy),
      .lsu_dc_req_valid_o     (lsu_dc_req_valid),
      .lsu_dc_req_o           (lsu_dc_req),
      .lsu_dc_req_gnt_i       (lsu_dc_req_gnt),
      .lsu_dc_paddr_m2_o      (lsu_dc_paddr_m2),
      .lsu_dc_kill_m2_o       (lsu_dc_kill_m2),
      .dc_lsu_rsp_m3_i        (dc_lsu_rsp_m3),
      .dc_lsu_rdata_m3_i      (dc_lsu_rdata_m3),
      .dc_lsu_fbdata_m3_i     (dc_lsu_fbdata_m3),
      .dc_lsu_preempt_m2_i    (dc_lsu_preempt_m2),
      .dc_lsu_done_i          (dc_lsu_done),
      .dc_lsu_fill_i          (dc_lsu_fill),
      .dc_lsu_mshr_free_i     (dc_lsu_mshr_free),
      .dc_lsu_mshr_err_i      (dc_lsu_mshr_err),
      .dc_lsu_mshr_avail_i    (dc_lsu_mshr_avail),
      .lsu_dc_clean_req_o     (lsu_dc_clean_req),
      .dc_lsu_clean_done_i    (dc_lsu_clean_done),
      .dc_biu_dev_valid_o     (dc_biu_dev_valid),
      .dc_biu_dev_ready_i     (biu_dc_dev_ready),
      .dc_biu_dev_req_o       (dc_biu_dev_req),
      .biu_dc_dev_valid_i     (biu_dc_dev_valid),
      .biu_dc_dev_rsp_i       (biu_dc_dev_rsp)
  );

  wk_dcache u_dcache (
      .clk_i              (clk_mem),
      .rst_ni             (rst_n),
      .lsu_dc_req_valid_i (lsu_dc_req_valid),
      .lsu_dc_req_i       (lsu_dc_req),
      .lsu_dc_req_gnt_o   (lsu_dc_req_gnt),
      .lsu_dc_paddr_m2_i  (lsu_dc_paddr_m2),
      .lsu_dc_kill_m2_i   (lsu_dc_kill_m2),
      .dc_lsu_rsp_m3_o    (dc_lsu_rsp_m3),
      .dc_lsu_rdata_m3_o  (dc_lsu_rdata_m3),
      .dc_lsu_fbdata_m3_o (dc_lsu_fbdata_m3),
      .dc_lsu_preempt_m2_o(dc_lsu_preempt_m2),
      .dc_lsu_done_o      (dc_lsu_done),
      .mmu_dc_walk_valid_i(mmu_dc_walk_valid),
      .mmu_dc_walk_req_i  (mmu_dc_walk_req),
      .dc_mmu_walk_ready_o(dc_mmu_walk_ready),
      .dc_mmu_walk_rsp_o  (dc_mmu_walk_rsp),
      .dc_mmu_walk_wake_o (dc_mmu_walk_wake),
      .dc_lsu_fill_o      (dc_lsu_fill),
      .dc_lsu_mshr_free_o (dc_lsu_mshr_free),
      .dc_lsu_mshr_err_o  (dc_lsu_mshr_err),
      .dc_lsu_mshr_avail_o(dc_lsu_mshr_avail),
      .lsu_dc_clean_req_i (lsu_dc_clean_req),
      .dc_lsu_clean_done_o(dc_lsu_clean_done),
      .dc_biu_rd_valid_o  (dc_biu_rd_valid),
      .dc_biu_rd_ready_i  (biu_dc_rd_ready),
      .dc_biu_rd_req_o    (dc_biu_rd_req),
      .biu_dc_rd_valid_i  (biu_dc_rd_valid),
      .biu_dc_rd_beat_i   (biu_dc_rd_beat),
      .dc_biu_wr_valid_o  (dc_biu_wr_valid),
      .dc_biu_wr_ready_i  (biu_dc_wr_ready),
      .dc_biu_wr_req_o    (dc_biu_wr_req),
      .biu_dc_wr_valid_i  (biu_dc_wr_valid),
      .biu_dc_wr_rsp_i    (biu_dc_wr_rsp),
      .csr_dc_pf_en_i     (csr_state.wkctrl[WKCTRL_STREAM_PREFETCH_BIT]),
      .csr_dc_pmp_cfg_i   (csr_mmu_pmp_cfg),
      .csr_dc_pmp_addr_i  (csr_mmu_pmp_addr),
      .csr_dc_ld_st_priv_i(csr_state.ld_st_priv),
      .dc_csr_events_o    (dc_evt),
      .dc_csr_occ_o       (dc_occ),
      .dc_pmu_busy_o      (dc_pmu_busy)
  );

  // ==========================================================================================
  // ROB, commit, CSR file
  // ==========================================================================================
  wk_rob #(
      .FPU_PRESENT(1'b1)
  ) u_rob (
      .clk_i                  (clk_be),
      .clk_irq_i              (clk_core_i),
      .rst_ni                 (rst_n),
      .hart_id_i              (hart_id_i),
      .time_i                 (time_i),
      .irq_m_ext_i            (irq_m_ext_i),
      .irq_s_ext_i            (irq_s_ext_i),
      .irq_m_timer_i          (irq_m_timer_i),
      .irq_m_soft_i           (irq_m_soft_i),
      .dm_core_haltreq_i      (dm_core_haltreq),
      .dm_core_resethaltreq_i (dm_core_resethaltreq),
      .csr_stoptime_o         (stoptime),
      .dis_rob_valid_i        (dis_rob_valid),
      .dis_rob_uop_i          (dis_rob_uop),
      .rob_dis_tail_o         (rob_dis_tail),
      .rob_dis_free_o         (rob_dis_free),
      .rob_dis_empty_o        (rob_dis_empty),
      .exu_rob_complete_i     (exu_rob_complete),
      .lsu_rob_complete_i     (lsu_rob_complete),
      .fpu_rob_complete_i     (fpu_rob_complete),
      .exu_br_update_i        (exu_br_update),
      .lsu_rob_replay_valid_i (lsu_rob_replay_valid),
      .lsu_rob_replay_ptr_i   (lsu_rob_replay_ptr),
      .lsu_rob_sq_empty_i     (lsu_rob_sq_empty),
      .rob_lsu_dclean_req_o   (rob_lsu_dclean_req),
      .lsu_rob_dclean_done_i  (lsu_rob_dclean_done),
      .rob_lsu_commit_loads_o (rob_lsu_commit_loads),
      .rob_lsu_commit_stores_o(rob_lsu_commit_stores),
      .rob_lsu_head_o         (rob_lsu_head),
      .rob_lsu_head_valid_o   (rob_lsu_head_valid),
      .rob_ren_commit_o       (rob_ren_commit),
      .rob_ftq_commit_o       (rob_ftq_commit),
      .rob_ftq_rd_idx_o       (rob_ftq_rd_idx),
      .ftq_rob_rd_pc_i        (ftq_rob_rd_pc),
      .rob_flush_o            (rob_flush),
      .rob_mmu_sfence_o       (rob_mmu_sfence),
      .exu_csr_req_i          (exu_csr_req),
      .csr_exu_rsp_o          (csr_exu_rsp),
      .csr_state_o            (csr_state),
      .csr_mmu_pmp_cfg_o      (csr_mmu_pmp_cfg),
      .csr_mmu_pmp_addr_o     (csr_mmu_pmp_addr),
      .csr_mmu_adue_o         (csr_mmu_adue),
      .evt_csr_events_i       (core_events),
      .evt_csr_occ_i          (dc_occ),
      .biu_csr_buserr_valid_i (biu_csr_buserr_valid),
      .biu_csr_buserr_resp_i  (biu_csr_buserr_resp),
      .biu_csr_buserr_id_i    (biu_csr_buserr_id),
      .biu_csr_buserr_addr_i  (biu_csr_buserr_addr),
      .lsu_csr_buserr_valid_i (lsu_csr_buserr_valid),
      .lsu_csr_buserr_addr_i  (lsu_csr_buserr_addr),
      .bus_error_irq_o        (bus_error_irq_o),
      .rob_pmu_wfi_idle_o     (rob_pmu_wfi_idle),
      .csr_pmu_wake_o         (csr_pmu_wake),
      .csr_pmu_irq_en_o       (csr_pmu_irq_en),
      .csr_trig_cfg_o         (csr_trig_cfg)
  );

  // ==========================================================================================
  // MMU: ITLB, DTLB, walkers, walk cache, PMP
  // ==========================================================================================
  wk_mmu u_mmu (
      .clk_i                 (clk_mem),
      .clk_walk_i            (clk_walk),
      .rst_ni                (rst_n),
      .csr_state_i           (csr_state),
      .csr_mmu_adue_i        (csr_mmu_adue),
      .csr_mmu_pmp_cfg_i     (csr_mmu_pmp_cfg),
      .csr_mmu_pmp_addr_i    (csr_mmu_pmp_addr),
      .rob_flush_i           (rob_flush),
      .ifu_mmu_itlb_req_i    (ifu_mmu_itlb_req),
      .mmu_ifu_itlb_rsp_o    (mmu_ifu_itlb_rsp),
      .mmu_ifu_itlb_pmp_o    (mmu_ifu_itlb_pmp),
      .lsu_mmu_dtlb_req_i    (lsu_mmu_dtlb_req),
      .lsu_mmu_dtlb_oldest_i (lsu_mmu_dtlb_oldest),
      .mmu_lsu_dtlb_rsp_o    (mmu_lsu_dtlb_rsp),
      .mmu_lsu_dtlb_wake_o   (mmu_lsu_dtlb_wake),
      .lsu_mmu_sfence_valid_i(lsu_mmu_sfence_valid),
      .lsu_mmu_sfence_i      (lsu_mmu_sfence),
      .rob_mmu_sfence_i      (rob_mmu_sfence),
      .mmu_dc_walk_valid_o   (mmu_dc_walk_valid),
      .mmu_dc_walk_req_o     (mmu_dc_walk_req),
      .dc_mmu_walk_ready_i   (dc_mmu_walk_ready),
      .dc_mmu_walk_rsp_i     (dc_mmu_walk_rsp),
      .dc_mmu_walk_wake_i    (dc_mmu_walk_wake),
      .mmu_biu_walk_valid_o  (mmu_biu_walk_valid),
      .biu_mmu_walk_ready_i  (biu_mmu_walk_ready),
      .mmu_biu_walk_paddr_o  (mmu_biu_walk_paddr),
      .biu_mmu_walk_valid_i  (biu_mmu_walk_valid),
      .biu_mmu_walk_rsp_i    (biu_mmu_walk_rsp),
      .mmu_csr_events_o      (mmu_evt),
      .mmu_pmu_busy_o        (mmu_pmu_busy)
  );

  // ==========================================================================================
  // Bus interface and AXI clock-domain crossing
  // ==========================================================================================

  wk_biu #(
      .N_WALK(N_WALK)
  ) u_biu (
      .clk_i                       (clk_core_i),
      .rst_ni                      (rst_biu_n),
      .core_reset_i                (core_biu_reset),
      .ic_biu_rd_valid_i           (ic_biu_rd_valid),
      .ic_biu_rd_ready_o           (biu_ic_rd_ready),
      .ic_biu_rd_req_i             (ic_biu_rd_req),
      .biu_ic_rd_valid_o           (biu_ic_rd_valid),
      .biu_ic_rd_beat_o            (biu_ic_rd_beat),
      .dc_biu_rd_valid_i           (dc_biu_rd_valid),
      .dc_biu_rd_ready_o           (biu_dc_rd_ready),
      .dc_biu_rd_req_i             (dc_biu_rd_req),
      .biu_dc_rd_valid_o           (biu_dc_rd_valid),
      .biu_dc_rd_beat_o            (biu_dc_rd_beat),
      .dc_biu_wr_valid_i           (dc_biu_wr_valid),
      .dc_biu_wr_ready_o           (biu_dc_wr_ready),
      .dc_biu_wr_req_i             (dc_biu_wr_req),
      .biu_dc_wr_valid_o           (biu_dc_wr_valid),
      .biu_dc_wr_rsp_o             (biu_dc_wr_rsp),
      .dc_biu_dev_valid_i          (dc_biu_dev_valid),
      .dc_biu_dev_ready_o          (biu_dc_dev_ready),
      .dc_biu_dev_req_i            (dc_biu_dev_req),
      .biu_dc_dev_valid_o          (biu_dc_dev_valid),
      .biu_dc_dev_rsp_o            (biu_dc_dev_rsp),
      .mmu_biu_walk_valid_i        (mmu_biu_walk_valid),
      .mmu_biu_walk_ready_o        (biu_mmu_walk_ready),
      .mmu_biu_walk_paddr_i        (mmu_biu_walk_paddr),
      .biu_mmu_walk_valid_o        (biu_mmu_walk_valid),
      .biu_mmu_walk_rsp_o          (biu_mmu_walk_rsp),
      .biu_dm_win_dev_valid_o      (biu_dm_win_dev_valid),
      .dm_biu_win_dev_ready_i      (dm_biu_win_dev_ready),
      .biu_dm_win_dev_req_o        (biu_dm_win_dev_req),
      .dm_biu_win_dev_rsp_valid_i  (dm_biu_win_dev_rsp_valid),
      .dm_biu_win_dev_rsp_i        (dm_biu_win_dev_rsp),
      .biu_dm_win_line_valid_o     (biu_dm_win_line_valid),
      .dm_biu_win_line_ready_i     (dm_biu_win_line_ready),
      .biu_dm_win_line_req_o       (biu_dm_win_line_req),
      .dm_biu_win_line_beat_valid_i(dm_biu_win_line_beat_valid),
      .dm_biu_win_line_beat_i      (dm_biu_win_line_beat),
      .dm_biu_sba_valid_i          (dm_biu_sba_valid),
      .biu_dm_sba_ready_o          (biu_dm_sba_ready),
      .dm_biu_sba_req_i            (dm_biu_sba_req),
      .biu_dm_sba_valid_o          (biu_dm_sba_valid),
      .biu_dm_sba_rsp_o            (biu_dm_sba_rsp),
      .pmu_biu_sba_hold_i          (pmu_biu_sba_hold),
      .biu_csr_buserr_valid_o      (biu_csr_buserr_valid),
      .biu_csr_buserr_resp_o       (biu_csr_buserr_resp),
      .biu_csr_buserr_id_o         (biu_csr_buserr_id),
      .biu_csr_buserr_addr_o       (biu_csr_buserr_addr),
      .biu_pmu_idle_o              (biu_pmu_idle),
      .biu_axi_aw_valid_o          (biu_axi_aw_valid),
      .axi_biu_aw_ready_i          (axi_biu_aw_ready),
      .biu_axi_aw_o                (biu_axi_aw),
      .biu_axi_w_valid_o           (biu_axi_w_valid),
      .axi_biu_w_ready_i           (axi_biu_w_ready),
      .biu_axi_w_o                 (biu_axi_w),
      .axi_biu_b_valid_i           (axi_biu_b_valid),
      .biu_axi_b_ready_o           (biu_axi_b_ready),
      .axi_biu_b_i                 (axi_biu_b),
      .biu_axi_ar_valid_o          (biu_axi_ar_valid),
      .axi_biu_ar_ready_i          (axi_biu_ar_ready),
      .biu_axi_ar_o                (biu_axi_ar),
      .axi_biu_r_valid_i           (axi_biu_r_valid),
      .biu_axi_r_ready_o           (biu_axi_r_ready),
      .axi_biu_r_i                 (axi_biu_r)
  );

  wk_axi_cdc u_axi_cdc (
      .test_en_i         (test_en_i),
      .clk_core_i        (clk_core_i),
      .rst_biu_ni        (rst_biu_n),
      .biu_axi_aw_valid_i(biu_axi_aw_valid),
      .axi_biu_aw_ready_o(axi_biu_aw_ready),
      .biu_axi_aw_i      (biu_axi_aw),
      .biu_axi_w_valid_i (biu_axi_w_valid),
      .axi_biu_w_ready_o (axi_biu_w_ready),
      .biu_axi_w_i       (biu_axi_w),
      .axi_biu_b_valid_o (axi_biu_b_valid),
      .biu_axi_b_ready_i (biu_axi_b_ready),
      .axi_biu_b_o       (axi_biu_b),
      .biu_axi_ar_valid_i(biu_axi_ar_valid),
      .axi_biu_ar_ready_o(axi_biu_ar_ready),
      .biu_axi_ar_i      (biu_axi_ar),
      .axi_biu_r_valid_o (axi_biu_r_valid),
      .biu_axi_r_ready_i (biu_axi_r_ready),
      .axi_biu_r_o       (axi_biu_r),
      .clk_axi_i         (clk_axi_i),
      .rst_axi_ni        (rst_axi_n),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awqos       (m_axi_awqos),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arqos       (m_axi_arqos),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready)
  );

  // ==========================================================================================
  // Debug: JTAG transport (TCK domain, DMI crossing inside) and Debug Module, on the
  // free-running core clock, reset by the Debug Module reset only (doc/debug.rst); the DM's
  // window ports are reset with their requester, the bus interface (rst_win_ni)
  // ==========================================================================================
  wk_dbg_dtm u_dbg_dtm (
      .test_mode_i    (test_en_i),
      .tck_i          (tck_i),
      .tms_i          (tms_i),
      .tdi_i          (tdi_i),
      .trst_ni        (trst_ni),
      .tdo_o          (tdo_o),
      .tdo_en_o       (tdo_en_o),
      .clk_i          (clk_core_i),
      .rst_ni         (rst_dm_n),
      .dmi_req_valid_o(dtm_dm_dmi_req_valid),
      .dmi_req_ready_i(dm_dtm_dmi_req_ready),
      .dmi_req_o      (dtm_dm_dmi_req),
      .dmi_rsp_valid_i(dm_dtm_dmi_rsp_valid),
      .dmi_rsp_ready_o(dtm_dm_dmi_rsp_ready),
      .dmi_rsp_i      (dm_dtm_dmi_rsp)
  );

  wk_dbg_dm u_dbg_dm (
      .clk_i                 (clk_core_i),
      .rst_ni                (rst_dm_n),
      .rst_win_ni            (rst_biu_n),
      .rst_win_state_ni      (rst_biu_state_n),
      .dmi_req_valid_i       (dtm_dm_dmi_req_valid),
      .dmi_req_ready_o       (dm_dtm_dmi_req_ready),
      .dmi_req_i             (dtm_dm_dmi_req),
      .dmi_rsp_valid_o       (dm_dtm_dmi_rsp_valid),
      .dmi_rsp_ready_i       (dtm_dm_dmi_rsp_ready),
      .dmi_rsp_o             (dm_dtm_dmi_rsp),
      .dm_core_haltreq_o     (dm_core_haltreq),
      .dm_core_resethaltreq_o(dm_core_resethaltreq),
      .dm_core_reset_o       (dm_core_reset),
      .core_dm_in_reset_i    (core_dm_in_reset),
      .ndmreset_o            (ndmreset_o),
      .dmactive_o            (dmactive_o),
      .win_dev_valid_i       (biu_dm_win_dev_valid),
      .win_dev_ready_o       (dm_biu_win_dev_ready),
      .win_dev_req_i         (biu_dm_win_dev_req),
      .win_dev_rsp_valid_o   (dm_biu_win_dev_rsp_valid),
      .win_dev_rsp_o         (dm_biu_win_dev_rsp),
      .win_line_valid_i      (biu_dm_win_line_valid),
      .win_line_ready_o      (dm_biu_win_line_ready),
      .win_line_req_i        (biu_dm_win_line_req),
      .win_line_beat_valid_o (dm_biu_win_line_beat_valid),
      .win_line_beat_o       (dm_biu_win_line_beat),
      .dm_biu_sba_valid_o    (dm_biu_sba_valid),
      .biu_dm_sba_ready_i    (biu_dm_sba_ready),
      .dm_biu_sba_req_o      (dm_biu_sba_req),
      .biu_dm_sba_valid_i    (biu_dm_sba_valid),
      .biu_dm_sba_rsp_i      (biu_dm_sba_rsp)
  );

  // The hart is in debug mode with dcsr.stoptime: the SoC's timer stops (a CSR-file flop).
  assign stoptime_o = stoptime;

  // ==========================================================================================
  // Power controller: clock gates, WFI light idle, Q-Channel
  // ==========================================================================================
  // Fine-grained gates: each unit raises its clock enable (fpu_pmu_busy, pf_pmu_busy,
  // mmu_pmu_busy) a cycle before work reaches it. The LQ and SQ run while either holds an
  // entry or dispatch writes one this cycle.
  assign lsu_pmu_lsq_busy = lsu_pmu_lq_sq_busy || (dis_lsu_valid != '0);

  wk_pmu u_pmu (
      .clk_i                (clk_core_i),
      .rst_ni               (rst_n),
      .test_en_i            (test_en_i),
      .qreq_ni              (qreq_ni),
      .qaccept_no           (qaccept_no),
      .qdeny_o              (qdeny_o),
      .qactive_o            (qactive_o),
      .irq_lines_i          ({irq_m_ext_i, irq_s_ext_i, irq_m_timer_i, irq_m_soft_i}),
      .csr_pmu_irq_en_i     (csr_pmu_irq_en),
      .csr_pmu_wake_i       (csr_pmu_wake),
      .dm_core_haltreq_i    (dm_core_haltreq),
      .csr_pmu_debug_mode_i (csr_state.debug_mode),
      .dm_pmu_sba_valid_i   (dm_biu_sba_valid),
      .pmu_biu_sba_hold_o   (pmu_biu_sba_hold),
      .rob_pmu_wfi_idle_i   (rob_pmu_wfi_idle),
      .rob_pmu_empty_i      (rob_dis_empty),
      .isu_pmu_idle_i       (isu_pmu_idle),
      .exu_pmu_idle_i       (exu_pmu_idle),
      .ifu_pmu_idle_i       (ifu_pmu_idle),
      .lsu_pmu_busy_i       (lsu_pmu_busy),
      .dc_pmu_busy_i        (dc_pmu_busy),
      .biu_pmu_idle_i       (biu_pmu_idle),
      .fpu_pmu_busy_i       (fpu_pmu_busy),
      .pf_pmu_busy_i        (pf_pmu_busy),
      .mmu_pmu_busy_i       (mmu_pmu_busy),
      .lsu_pmu_lsq_busy_i   (lsu_pmu_lsq_busy),
      .pmu_lsu_dclean_req_o (pmu_lsu_dclean_req),
      .lsu_pmu_dclean_done_i(lsu_pmu_dclean_done),
      .pmu_dis_stop_o       (pmu_dis_stop),
      .clk_fe_o             (clk_fe),
      .clk_be_o             (clk_be),
      .clk_mem_o            (clk_mem),
      .clk_fpu_o            (clk_fpu),
      .clk_pf_o             (clk_pf),
      .clk_walk_o           (clk_walk),
      .clk_lsq_o            (clk_lsq)
  );

endmodule
