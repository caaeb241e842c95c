// tb_dcache: unit test of the L1 data cache with the bus interface and the AXI clock crossing,
// connected as wk_core connects them (data cache, bus interface and common cells sections).
// The load-store unit's side is played by wk_dcache_tb_lsu (loads, stores, probes, AMOs, kills,
// cleans) and the device port by wk_dcache_tb_dev; the I-cache and walker ports of wk_biu carry
// competing reads (wk_dcache_tb_side); wk_dcache_tb_axi_slave is the memory, with per-phase
// latency, back-pressure, reordering and error ranges; wk_csr takes the write-error record
// (wk_dcache_tb_buserr checks the status CSR and the interrupt). Clocks: core 2.5 ns; the AXI
// period drifts between 0.75 and 3 core periods, from a random phase. Phases: traffic with
// cleans, a reset of both domains under traffic, more traffic, a final clean after which the
// slave's memory must equal the reference, a directed clean, directed walker A/D updates
// (wk_dcache_tb_walk) and the streaming-read measurements at 400/200 MHz (FIGURE lines).
// Bound checkers: wk_axi4_sva and wk_dcache_tb_axi_attr_sva at the AXI port, wk_biu_sva and
// the common-cell checkers.
// Plusargs: +seed=N, +ops=N (per traffic phase), +store_retry_wait=N (cycles a store write
// waits after DC_RETRY; default 1 to 3 per phase), +axi_half_ps=N (fixed AXI half period),
// +lsu_trace, +axi_trace. Fails on any reference mismatch, assertion, missed cover point or
// watchdog; prints a summary.
module tb_dcache;
  import wk_pkg::*;
  import wk_dc_pkg::*;
  import wk_dcache_tb_pkg::*;

  localparam int unsigned CoreHalfPs = 1250;
  localparam int unsigned AxiHalfMinPs = 938;  // 0.75 core periods (AXI clock faster)
  localparam int unsigned AxiHalfMaxPs = 3750;  // 3 core periods
  localparam int unsigned AxiHalfNominalPs = 2500;  // 200 MHz: the measurements
  localparam int unsigned ChunkOps = 600;
  localparam longint unsigned MaxCoreCycles = 3_000_000;
  // Slave latency of the streaming-read figure, in AXI cycles: four line reads in flight carry
  // 80 % of the R channel (0.2 lines per cycle) only if a read takes at most 4 / 0.2 = 20
  // cycles from AR to its last beat, which is 16 cycles of latency and four beats.
  localparam int unsigned StreamLatFigure = 16;
  localparam int unsigned StreamLatPf = 8;
  longint unsigned stream_fresh = StreamBase;  // first page no stream has read
  localparam int unsigned StreamLat[7] = '{0, 2, 4, 6, 8, 12, 32};

  // ---------------------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------------------
  logic clk_core = 1'b0;
  logic clk_axi = 1'b0;
  logic rst_core_ext_n = 1'b1;  // falls at 1 ps: the asynchronous reset sees an edge
  logic rst_axi_ext_n = 1'b1;
  logic rst_dm_ext_n = 1'b1;  // wk_core's Debug Module reset: low only at power-on here
  logic rst_core_n;
  logic rst_axi_n;
  int unsigned axi_half_ps;
  int unsigned axi_half_min_seen = AxiHalfMaxPs;
  int unsigned axi_half_max_seen = AxiHalfMinPs;
  bit axi_clk_nominal = 0;  // set by the measurements: the AXI clock at 200 MHz
  longint unsigned seed;
  wk_rng tb_rng;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tb_rng = new(seed, 0);
    #1ps;
    rst_core_ext_n = 1'b0;
    rst_axi_ext_n  = 1'b0;
    rst_dm_ext_n   = 1'b0;
  end

  always #(CoreHalfPs * 1ps) clk_core = ~clk_core;

  // The AXI half period moves by a few picoseconds per cycle and turns at the bounds, so the
  // ratio sweeps slowly; every edge falls on an even picosecond, reset changes on odd ones.
  initial begin
    int step;
    int unsigned phase_ps;
    #2ps;
    axi_half_ps = 2 * (tb_rng.range(AxiHalfMinPs, AxiHalfMaxPs) / 2);
    step = 2 * tb_rng.range(1, 3);
    if ($value$plusargs("axi_half_ps=%d", axi_half_ps)) step = 0;
    phase_ps = 2 * tb_rng.range(0, 1500);
    #((phase_ps + 1) * 1ps);
    forever begin
      clk_axi = ~clk_axi;
      #(axi_half_ps * 1ps);
      if (clk_axi && axi_clk_nominal) begin
        axi_half_ps = AxiHalfNominalPs;
      end else if (clk_axi) begin
        if (step != 0 && (axi_half_ps + step > AxiHalfMaxPs ||
                          int'(axi_half_ps) + step < int'(AxiHalfMinPs))) begin
          step = step > 0 ? -2 * tb_rng.range(1, 3) : 2 * tb_rng.range(1, 3);
        end
        axi_half_ps = axi_half_ps + step;
        if (axi_half_ps < axi_half_min_seen) axi_half_min_seen = axi_half_ps;
        if (axi_half_ps > axi_half_max_seen) axi_half_max_seen = axi_half_ps;
      end
    end
  end

  // The core and bus reset domains as in wk_core (doc/integration.rst, Resets): each reset
  // input asserts its domain's reset at a core clock edge, at once only while every port is
  // low (power-on); a bus reset implies the core's. The AXI side's reset as in wk_core.
  wk_rst_gen u_core_rst_gen (
      .clk_i       (clk_core),
      .rst_ni      (rst_core_ext_n && rst_axi_ext_n),
      .rcv_rst_ni  (rst_axi_ext_n || rst_dm_ext_n),
      .clr_i       (1'b0),
      .test_mode_i (1'b0),
      .rst_no      (rst_core_n),
      .rst_state_no()
  );

  wk_rst_sync u_axi_rst_sync (
      .clk_i      (clk_axi),
      .rst_ni     (rst_axi_ext_n),
      .clr_i      (1'b0),
      .test_mode_i(1'b0),
      .rst_no     (rst_axi_n)
  );

  // The bus interface's reset domain, as in wk_core: the AXI reset at a core clock edge, and
  // the core's reset as data.
  logic rst_biu_n;
  logic core_biu_reset;

  wk_rst_gen u_biu_rst_gen (
      .clk_i       (clk_core),
      .rst_ni      (rst_axi_ext_n),
      .rcv_rst_ni  (rst_core_ext_n || rst_dm_ext_n),
      .clr_i       (1'b0),
      .test_mode_i (1'b0),
      .rst_no      (rst_biu_n),
      .rst_state_no()
  );

  wk_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_core_biu_reset_sync (
      .clk_i (clk_core),
      .rst_ni(rst_biu_n),
      .d_i   (!rst_core_n),
      .q_o   (core_biu_reset)
  );

  // ---------------------------------------------------------------------------------------
  // Design: wk_dcache, wk_biu, wk_axi_cdc
  // ---------------------------------------------------------------------------------------
  logic lsu_dc_req_valid;
  wk_dc_req_t lsu_dc_req;
  logic lsu_dc_req_gnt;
  wk_paddr_t lsu_dc_paddr_m2;
  logic lsu_dc_kill_m2;
  wk_dc_rsp_t dc_lsu_rsp_m3;
  logic [63:0] dc_lsu_rdata_m3;
  logic [63:0] dc_lsu_fbdata_m3;
  wk_dc_done_t dc_lsu_done;
  wk_dc_fill_t dc_lsu_fill;
  logic [MSHRS-1:0] dc_lsu_mshr_free;
  logic [MSHRS-1:0] dc_lsu_mshr_err;
  logic dc_lsu_mshr_avail;
  logic lsu_dc_clean_req;
  logic dc_lsu_clean_done;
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
  wk_events_t dc_evt;
  wk_evt_count_t dc_occ;
  logic dc_pf_en = 1'b0;  // stream prefetcher enable (wkctrl bit), set by the phases
  // PMP registers and the effective load/store privilege seen by the stream prefetcher's PMP
  // check. Outside the PMP phase: region 7 is TOR over all memory with R, W and X, so every
  // mode may read every line; privileged accesses are M mode.
  localparam int unsigned PmpN = wk_cfg_pkg::PMP_REGIONS;
  localparam int unsigned PmpWordW = PADDR_W - 2;
  localparam logic [7:0] PmpCfgTorRwx = 8'h0F;  // A = TOR, X, W, R
  localparam logic [7:0] PmpCfgNapotNone = 8'h18;  // A = NAPOT, no permission
  logic [PmpN-1:0][7:0] tb_pmp_cfg;
  logic [PmpN-1:0][PmpWordW-1:0] tb_pmp_addr;
  wk_priv_e tb_ld_st_priv = PRIV_M;
  // Lines of the PMP phase that no line read may touch (inclusive line addresses), when set
  bit pmp_watch = 0;
  longint unsigned pmp_deny_lo = 0;
  longint unsigned pmp_deny_hi = 0;

  task automatic pmp_default();
    tb_pmp_cfg = '0;
    tb_pmp_addr = '0;
    tb_pmp_cfg[PmpN-1] = PmpCfgTorRwx;
    tb_pmp_addr[PmpN-1] = '1;
    tb_ld_st_priv = PRIV_M;
    if (lsu != null) lsu.ld_st_m = 1;
  endtask

  initial pmp_default();
  logic mmu_dc_walk_valid;  // walker port, driven by the walker agent (directed phase)
  wk_dcw_req_t mmu_dc_walk_req;
  logic dc_mmu_walk_ready;
  wk_dcw_rsp_t [DCW_N-1:0] dc_mmu_walk_rsp;
  logic dc_mmu_walk_wake;
  logic dc_pmu_busy;

  logic ic_biu_rd_valid;
  logic biu_ic_rd_ready;
  wk_line_rd_req_t ic_biu_rd_req;
  logic biu_ic_rd_valid;
  wk_line_rd_beat_t biu_ic_rd_beat;
  logic dc_biu_dev_valid;
  logic biu_dc_dev_ready;
  wk_dev_req_t dc_biu_dev_req;
  logic biu_dc_dev_valid;
  wk_dev_rsp_t biu_dc_dev_rsp;
  logic [WALKERS-1:0] mmu_biu_walk_valid;
  logic [WALKERS-1:0] biu_mmu_walk_ready;
  wk_paddr_t [WALKERS-1:0] mmu_biu_walk_paddr;
  logic [WALKERS-1:0] biu_mmu_walk_valid;
  wk_dev_rsp_t [WALKERS-1:0] biu_mmu_walk_rsp;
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

  logic [3:0] m_axi_awid;
  logic [55:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [55:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic slave_idle;

  wk_dcache u_dcache (
      .clk_i              (clk_core),
      .rst_ni             (rst_core_n),
      .lsu_dc_req_valid_i (lsu_dc_req_valid),
      .lsu_dc_req_i       (lsu_dc_req),
      .lsu_dc_req_gnt_o   (lsu_dc_req_gnt),
      .lsu_dc_paddr_m2_i  (lsu_dc_paddr_m2),
      .lsu_dc_kill_m2_i   (lsu_dc_kill_m2),
      .dc_lsu_rsp_m3_o    (dc_lsu_rsp_m3),
      .dc_lsu_rdata_m3_o  (dc_lsu_rdata_m3),
      .dc_lsu_fbdata_m3_o (dc_lsu_fbdata_m3),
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
      .csr_dc_pf_en_i     (dc_pf_en),
      .csr_dc_pmp_cfg_i   (tb_pmp_cfg),
      .csr_dc_pmp_addr_i  (tb_pmp_addr),
      .csr_dc_ld_st_priv_i(tb_ld_st_priv),
      .dc_csr_events_o    (dc_evt),
      .dc_csr_occ_o       (dc_occ),
      .dc_pmu_busy_o      (dc_pmu_busy)
  );

  wk_biu #(
      .N_WALK(WALKERS)
  ) u_biu (
      .clk_i                       (clk_core),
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
      // No Debug Module: the device addresses of this test lie outside its window.
      .biu_dm_win_dev_valid_o      (),
      .dm_biu_win_dev_ready_i      (1'b0),
      .biu_dm_win_dev_req_o        (),
      .dm_biu_win_dev_rsp_valid_i  (1'b0),
      .dm_biu_win_dev_rsp_i        ('0),
      .biu_dm_win_line_valid_o     (),
      .dm_biu_win_line_ready_i     (1'b0),
      .biu_dm_win_line_req_o       (),
      .dm_biu_win_line_beat_valid_i(1'b0),
      .dm_biu_win_line_beat_i      ('0),
      .dm_biu_sba_valid_i          (1'b0),
      .biu_dm_sba_ready_o          (),
      .dm_biu_sba_req_i            ('0),
      .biu_dm_sba_valid_o          (),
      .biu_dm_sba_rsp_o            (),
      .pmu_biu_sba_hold_i          (1'b0),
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
      .test_en_i         (1'b0),
      .clk_core_i        (clk_core),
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
      .clk_axi_i         (clk_axi),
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

  // The CSR file's bus-error status and interrupt, fed by the bus interface's record as in
  // wk_core; its ALU0 and commit ports are played by wk_dcache_tb_buserr.
  wk_csr_req_t tb_csr_req;
  wk_csr_rsp_t csr_tb_rsp;
  wk_rob_pkg::wk_rob_csr_cmt_t tb_csr_cmt;
  logic bus_error_irq;

  wk_csr u_csr (
      .clk_i                 (clk_core),
      .clk_irq_i             (clk_core),
      .rst_ni                (rst_core_n),
      .hart_id_i             (64'd0),
      .time_i                (64'd0),
      .irq_m_ext_i           (1'b0),
      .irq_s_ext_i           (1'b0),
      .irq_m_timer_i         (1'b0),
      .irq_m_soft_i          (1'b0),
      .dm_core_haltreq_i     (1'b0),
      .dm_core_resethaltreq_i(1'b0),
      .exu_csr_req_i         (tb_csr_req),
      .csr_exu_rsp_o         (csr_tb_rsp),
      .rob_csr_trap_i        ('0),
      .rob_csr_cmt_i         (tb_csr_cmt),
      .rob_csr_dbg_i         ('0),
      .flush_i               (1'b0),
      .csr_rob_o             (),
      .csr_rob_trap_pc_o     (),
      .evt_csr_events_i      (dc_evt),
      .evt_csr_occ_i         (dc_occ),
      .biu_csr_buserr_valid_i(biu_csr_buserr_valid),
      .biu_csr_buserr_resp_i (biu_csr_buserr_resp),
      .biu_csr_buserr_id_i   (biu_csr_buserr_id),
      .biu_csr_buserr_addr_i (biu_csr_buserr_addr),
      .bus_error_irq_o       (bus_error_irq),
      .csr_state_o           (),
      .csr_mmu_pmp_cfg_o     (),
      .csr_mmu_pmp_addr_o    (),
      .csr_mmu_adue_o        (),
      .csr_pmu_wake_o        ()
  );

  wk_dcache_tb_axi_slave u_mem (
      .clk_i        (clk_axi),
      .rst_ni       (rst_axi_n),
      .idle_o       (slave_idle),
      .s_axi_awid   (m_axi_awid),
      .s_axi_awaddr (m_axi_awaddr),
      .s_axi_awlen  (m_axi_awlen),
      .s_axi_awsize (m_axi_awsize),
      .s_axi_awburst(m_axi_awburst),
      .s_axi_awlock (m_axi_awlock),
      .s_axi_awcache(m_axi_awcache),
      .s_axi_awprot (m_axi_awprot),
      .s_axi_awqos  (m_axi_awqos),
      .s_axi_awvalid(m_axi_awvalid),
      .s_axi_awready(m_axi_awready),
      .s_axi_wdata  (m_axi_wdata),
      .s_axi_wstrb  (m_axi_wstrb),
      .s_axi_wlast  (m_axi_wlast),
      .s_axi_wvalid (m_axi_wvalid),
      .s_axi_wready (m_axi_wready),
      .s_axi_bid    (m_axi_bid),
      .s_axi_bresp  (m_axi_bresp),
      .s_axi_bvalid (m_axi_bvalid),
      .s_axi_bready (m_axi_bready),
      .s_axi_arid   (m_axi_arid),
      .s_axi_araddr (m_axi_araddr),
      .s_axi_arlen  (m_axi_arlen),
      .s_axi_arsize (m_axi_arsize),
      .s_axi_arburst(m_axi_arburst),
      .s_axi_arlock (m_axi_arlock),
      .s_axi_arcache(m_axi_arcache),
      .s_axi_arprot (m_axi_arprot),
      .s_axi_arqos  (m_axi_arqos),
      .s_axi_arvalid(m_axi_arvalid),
      .s_axi_arready(m_axi_arready),
      .s_axi_rid    (m_axi_rid),
      .s_axi_rdata  (m_axi_rdata),
      .s_axi_rresp  (m_axi_rresp),
      .s_axi_rlast  (m_axi_rlast),
      .s_axi_rvalid (m_axi_rvalid),
      .s_axi_rready (m_axi_rready)
  );

  // ---------------------------------------------------------------------------------------
  // Requesters on the core clock: one call per edge, outputs registered
  // ---------------------------------------------------------------------------------------
  tb_dc_obs_t obs;
  longint unsigned core_cycle = 0;

  always_comb begin
    obs.gnt = lsu_dc_req_gnt;
    obs.rsp = dc_lsu_rsp_m3;
    obs.rdata = dc_lsu_rdata_m3;
    obs.fbdata = dc_lsu_fbdata_m3;
    obs.done = dc_lsu_done;
    obs.fill = dc_lsu_fill;
    obs.mshr_free = dc_lsu_mshr_free;
    obs.mshr_err = dc_lsu_mshr_err;
    obs.mshr_avail = dc_lsu_mshr_avail;
    obs.clean_done = dc_lsu_clean_done;
    obs.rd_valid = dc_biu_rd_valid;
    obs.rd_ready = biu_dc_rd_ready;
    obs.rd_req = dc_biu_rd_req;
    obs.beat_valid = biu_dc_rd_valid;
    obs.beat = biu_dc_rd_beat;
    obs.wr_valid = dc_biu_wr_valid;
    obs.wr_ready = biu_dc_wr_ready;
    obs.wr_req = dc_biu_wr_req;
    obs.wr_rsp_valid = biu_dc_wr_valid;
    obs.wr_rsp = biu_dc_wr_rsp;
    obs.events = dc_evt;
    obs.busy = dc_pmu_busy;
    obs.buserr_valid = biu_csr_buserr_valid;
    obs.buserr_resp = biu_csr_buserr_resp;
    obs.buserr_id = biu_csr_buserr_id;
    obs.buserr_addr = biu_csr_buserr_addr;
    obs.pf_en = dc_pf_en;
    obs.pf_alloc = u_dcache.alloc && u_dcache.alloc_pf;
    obs.pf_idx = DCACHE_MSHR_W'(u_dcache.u_mshr.alloc_idx);
    obs.pf_pa = {u_dcache.pf_line, u_dcache.pf_crit};
    obs.pf_vidx = {u_dcache.pf_set_idx, u_dcache.pf_crit};
    obs.pf_priv = u_dcache.pf_priv;
    obs.pf_kept = u_dcache.pf_req && !u_dcache.u_pipe.pf_mshr_ok;
    obs.pf_present = u_dcache.u_pfchk.valid_q && u_dcache.u_pfchk.present;
    obs.pf_take = u_dcache.of_take;
    obs.pf_take_pa = u_dcache.u_pfchk.offer_pa;
    obs.pf_denied = u_dcache.u_pfchk.valid_q && !u_dcache.u_pfchk.present
        && !u_dcache.u_pfchk.pmp_ok_q;
    obs.inst_valid = u_dcache.inst_go;
    obs.inst_idx = DCACHE_MSHR_W'(u_dcache.u_mshr.inst_idx);
    obs.occ = dc_occ;
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      if (lsu != null) begin
        lsu.reset();
        dev.reset();
        side.reset();
        axi_check.reset();
        buserr.reset();
      end
      lsu_dc_req_valid <= 1'b0;
      lsu_dc_req <= '0;
      lsu_dc_paddr_m2 <= '0;
      lsu_dc_kill_m2 <= 1'b0;
      lsu_dc_clean_req <= 1'b0;
      dc_biu_dev_valid <= 1'b0;
      dc_biu_dev_req <= '0;
      ic_biu_rd_valid <= 1'b0;
      ic_biu_rd_req <= '0;
      mmu_biu_walk_valid <= '0;
      mmu_biu_walk_paddr <= '0;
      mmu_dc_walk_valid <= 1'b0;
      mmu_dc_walk_req <= '0;
      if (walker != null) walker.reset();
      tb_csr_req <= '0;
      tb_csr_cmt <= '0;
    end else begin
      core_cycle++;
      if (core_cycle > MaxCoreCycles)
        $fatal(1, "[dcache tb] time limit of %0d core cycles", MaxCoreCycles);
      lsu.cycle_end(obs);
      walker.cycle_end(mmu_dc_walk_valid, dc_mmu_walk_ready, dc_mmu_walk_rsp, dc_mmu_walk_wake,
                       u_dcache.u_pipe.walk_alloc, int'(u_dcache.mshr_free_idx));
      dev.cycle_end(biu_dc_dev_ready, biu_dc_dev_valid, biu_dc_dev_rsp);
      side.cycle_end(biu_ic_rd_ready, biu_ic_rd_valid, biu_ic_rd_beat, biu_mmu_walk_ready,
                     biu_mmu_walk_valid, biu_mmu_walk_rsp);
      buserr.cycle_end(biu_csr_buserr_valid, biu_csr_buserr_resp, biu_csr_buserr_id,
                       64'(biu_csr_buserr_addr), bus_error_irq, csr_tb_rsp);
      lsu_dc_req_valid <= lsu.req_valid;
      lsu_dc_req <= lsu.req;
      lsu_dc_paddr_m2 <= lsu.paddr_m2;
      lsu_dc_kill_m2 <= lsu.kill_m2;
      lsu_dc_clean_req <= lsu.clean_req;
      dc_biu_dev_valid <= dev.valid;
      dc_biu_dev_req <= dev.req;
      ic_biu_rd_valid <= side.ic_valid;
      ic_biu_rd_req <= side.ic_req;
      mmu_biu_walk_valid <= side.walk_valid;
      mmu_biu_walk_paddr <= side.walk_paddr;
      mmu_dc_walk_valid <= walker.valid;
      mmu_dc_walk_req <= walker.req;
      tb_csr_req <= buserr.req;
      tb_csr_cmt <= '0;
      tb_csr_cmt.csr_commit <= buserr.commit;
    end
  end

  // AXI timing phases
  longint unsigned axi_cycle = 0;
  int unsigned profile_phases = 0;
  bit profile_locked = 0;  // the measurements set a fixed profile
  always @(posedge clk_axi) begin
    axi_cycle++;
    if (profile != null && !profile_locked && axi_cycle % 2500 == 0) begin
      profile.randomize_phase(tb_rng);
      profile_phases++;
    end
  end

  // Read bandwidth and misses in flight at the AXI port, D-cache IDs only: R beats, and line
  // reads between their AR and their last R beat, from the first to the last R beat of a
  // measurement (sums per AXI cycle, sampled at the beats).
  bit bw_on = 0;
  bit bw_started = 0;
  longint unsigned bw_first = 0;
  longint unsigned bw_last = 0;
  longint unsigned bw_beats = 0;
  int unsigned bw_open = 0;
  int unsigned bw_open_max = 0;
  longint unsigned bw_open_sum = 0;
  longint unsigned bw_open_sum_first = 0;
  longint unsigned bw_open_sum_last = 0;

  always @(posedge clk_axi) begin
    if (bw_on && rst_axi_n) begin
      bw_open_sum += 64'(bw_open);
      if (m_axi_rvalid && m_axi_rready && int'(m_axi_rid) < MSHRS) begin
        if (!bw_started) begin
          bw_first = axi_cycle;
          bw_open_sum_first = bw_open_sum;
        end
        bw_started = 1;
        bw_last = axi_cycle;
        bw_open_sum_last = bw_open_sum;
        bw_beats++;
        if (m_axi_rlast) bw_open--;
      end
      if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) < MSHRS) bw_open++;
      if (bw_open > bw_open_max) bw_open_max = bw_open;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------------------
  int unsigned ops_per_phase;
  int forced_retry_wait = -1;
  int unsigned resets = 0;
  wk_dcache_tb_stim stim;

  task automatic core_cycles(int unsigned n);
    repeat (n) @(posedge clk_core);
  endtask

  // Changes the access mix and rates every chunk of ops; asks for a clean now and then.
  task automatic traffic(int unsigned n);
    int unsigned left = n;
    int unsigned chunk;
    while (left > 0) begin
      chunk = left < ChunkOps ? left : ChunkOps;
      left -= chunk;
      stim.store_pct = tb_rng.range(10, 50);
      stim.probe_pct = tb_rng.range(0, 15);
      stim.amo_pct = tb_rng.range(0, 8);
      stim.alias_pct = tb_rng.range(0, 20);
      lsu.window_max = tb_rng.range(2, 16);
      lsu.offer_pct = tb_rng.chance(20) ? tb_rng.range(10, 40) : tb_rng.range(70, 100);
      lsu.oldest_pct = tb_rng.range(30, 100);
      lsu.mix_writes = tb_rng.chance(70);
      lsu.kill_pct = tb_rng.range(0, 8);
      lsu.retry_wait = forced_retry_wait >= 0 ? forced_retry_wait : tb_rng.range(1, 3);
      dev.rate_pct = tb_rng.range(0, 6);
      side.rate_pct = tb_rng.chance(25) ? 0 : tb_rng.range(2, 30);
      dev.enable = 1;
      side.enable = 1;
      // the stream prefetcher on in most chunks, switched in between (its enable bit)
      dc_pf_en = tb_rng.chance(70);
      lsu.ops_left += chunk;
      while (lsu.ops_left > 0) @(posedge clk_core);
      if (tb_rng.chance(30)) lsu.clean_wanted = 1;
    end
  endtask

  task automatic reset_under_traffic();
    int unsigned waited = 0;
    lsu.ops_left += 2000;
    // Wait for misses, write-backs and AXI traffic in flight.
    while (waited < 20000 && !(dc_pmu_busy && !slave_idle && !lsu.idle())) begin
      @(posedge clk_core);
      waited++;
    end
    core_cycles(tb_rng.range(0, 40));
    #(501ps);
    $display("[dcache tb] reset of both domains at %0t, %0d ops in the window, slave idle %0d",
             $realtime, lsu.window.size(), slave_idle);
    rst_core_ext_n = 1'b0;
    rst_axi_ext_n  = 1'b0;
    resets++;
    // At least three core cycles, as the integration rule asks.
    core_cycles(tb_rng.range(3, 12));
    #(501ps);
    if (tb_rng.chance(50)) rst_core_ext_n = 1'b1;
    else rst_axi_ext_n = 1'b1;
    core_cycles(tb_rng.range(0, 4));
    #(501ps);
    rst_core_ext_n = 1'b1;
    rst_axi_ext_n  = 1'b1;
    while (!(rst_core_n && rst_axi_n && rst_biu_n)) @(posedge clk_core);
    lsu.ops_left = 0;
  endtask

  task automatic drain();
    int unsigned waited = 0;
    lsu.ops_left = 0;
    dev.enable   = 0;
    side.enable  = 0;
    while (!(lsu.idle() && dev.idle() && side.idle())) @(posedge clk_core);
    lsu.clean_wanted = 1;
    while (lsu.clean_wanted || lsu.clean_state != wk_dcache_tb_lsu::CL_IDLE) @(posedge clk_core);
    while (waited < 64) begin
      @(posedge clk_core);
      waited = (biu_pmu_idle && slave_idle && !dc_pmu_busy) ? waited + 1 : 0;
    end
  endtask

  // Directed clean: one dirty line in the last set must be written back within a few cycles
  // (the engine skips clean sets; a scan would take a cycle per set), then a clean with no
  // dirty line must finish at once.
  localparam int unsigned CleanBoundCycles = 16;
  longint unsigned fig_clean_first_wb = 0;
  longint unsigned fig_clean_empty = 0;

  // Stream-prefetch PMP (doc/dcache.rst, Stream prefetcher, PMP): S-mode demand loads read
  // lines 0 to 15 of a fresh page with the prefetcher on; a NAPOT region of two lines (18 and
  // 19, within the prefetch distance past the stream's end) grants S mode nothing, the rest of
  // memory is readable. No line read may touch the two lines, and the prefetcher's check must
  // have denied them; the lines past them are prefetched again.
  task automatic pmp_stream();
    int unsigned bw;
    int unsigned open;
    int unsigned occ;
    int unsigned occ_max;
    longint unsigned page;
    longint unsigned denied_before;
    page = (stream_fresh + 64'hFFF) & ~64'hFFF;
    stream_fresh = page;
    pmp_deny_lo = (page >> LINE_OFF_W) + 18;
    pmp_deny_hi = (page >> LINE_OFF_W) + 19;
    tb_pmp_cfg[0] = PmpCfgNapotNone;
    tb_pmp_addr[0] = PmpWordW'(((page + 18 * 64) >> 2) + 15);  // 128 bytes at line 18
    tb_ld_st_priv = PRIV_S;
    lsu.ld_st_m = 0;
    denied_before = lsu.n_pf_denied;
    core_cycles(4);
    pmp_watch = 1;
    stream(StreamLatPf, 64, 16, 1, bw, open, occ, occ_max, 1, 3);
    core_cycles(200);
    pmp_watch = 0;
    if (lsu.n_pf_denied == denied_before) lsu.fail("PMP stream: no prefetch denied by PMP");
    $display("[dcache tb] PMP stream: %0d prefetches denied by PMP",
             lsu.n_pf_denied - denied_before);
    pmp_default();
    core_cycles(4);
  endtask

  always @(posedge clk_core) begin
    if (pmp_watch && dc_biu_rd_valid && (64'(dc_biu_rd_req.paddr) >> LINE_OFF_W) >= pmp_deny_lo
        && (64'(dc_biu_rd_req.paddr) >> LINE_OFF_W) <= pmp_deny_hi) begin
      lsu.fail($sformatf(
               "line read of %h, which PMP denies to the stream's demand", dc_biu_rd_req.paddr));
    end
  end

  task automatic clean_skip();
    longint unsigned pa;
    pa = ColdBase + 64'((DC_SETS - 1) * 64) + 64'(tb_rng.range(0, 7) * 8);
    lsu.add_store(pa);
    while (!lsu.idle()) @(posedge clk_core);
    lsu.clean_wanted = 1;
    while (lsu.clean_wanted || lsu.clean_state != wk_dcache_tb_lsu::CL_IDLE) @(posedge clk_core);
    fig_clean_first_wb = lsu.clean_first_wb;
    if (!lsu.clean_saw_wb) begin
      lsu.fail("directed clean: the dirty line in the last set was not written back");
    end else if (lsu.clean_first_wb > CleanBoundCycles || lsu.clean_first_wb >= DC_SETS / 2) begin
      lsu.fail($sformatf(
               "directed clean: %0d cycles to the write-back of the only dirty line (set %0d)",
               lsu.clean_first_wb,
               DC_SETS - 1
               ));
    end
    lsu.clean_wanted = 1;
    while (lsu.clean_wanted || lsu.clean_state != wk_dcache_tb_lsu::CL_IDLE) @(posedge clk_core);
    fig_clean_empty = lsu.clean_cycles;
    if (lsu.clean_saw_wb) lsu.fail("directed clean: a write-back with no dirty line");
    if (lsu.clean_cycles > CleanBoundCycles || lsu.clean_cycles >= DC_SETS / 2) begin
      lsu.fail($sformatf(
               "directed clean: %0d cycles for a clean with no dirty line", lsu.clean_cycles));
    end
  endtask

  // Directed walker A/D updates (data cache section, Walker port). An update of a PTE whose
  // line fill fails is told to wait (it allocates the line); once that MSHR has freed with the
  // error, the walker's next update of the line is answered DCW_FAULT and writes nothing. The
  // record is the walker's only until its next op: an update of a good line after it is
  // answered normally (DCW_DONE with the reference word, A and D set), and after a PTE read in
  // between, an update of the failing line allocates again before it is answered DCW_FAULT.
  localparam int unsigned WalkOpBound = 4000;  // core cycles to one walker result
  localparam int unsigned WalkWaitBound = 8;  // DCW_WAIT answers of one update at most

  task automatic walk_op(wk_dcw_kind_e kind, longint unsigned pa, bit set_d,
                         output wk_dcw_out_e out);
    int unsigned waited = 0;
    // the PTE the walk read: the reference word, so an update that hits is written
    walker.offer(kind, pa, lsu.ref_word(pa), set_d);
    while (!walker.got && waited < WalkOpBound) begin
      @(posedge clk_core);
      waited++;
    end
    if (!walker.got) begin
      lsu.dump();
      $fatal(1, "[dcache tb] walker op %s at %h: no result in %0d core cycles", kind.name(), pa,
             WalkOpBound);
    end
    out = walker.rsp.outcome;
  endtask

  task automatic walk_wake();
    int unsigned waited = 0;
    while (!walker.wake_seen && waited < WalkOpBound) begin
      @(posedge clk_core);
      waited++;
    end
    if (!walker.wake_seen) walker.fail("DCW_WAIT and no wake-up in the bound");
  endtask

  // An A/D update, offered again after each DCW_WAIT (once the wake-up came) or DCW_RETRY until
  // it is answered otherwise; waits counts the DCW_WAIT answers.
  task automatic walk_ad(longint unsigned pa, output wk_dcw_out_e out, output int unsigned waits);
    waits = 0;
    forever begin
      walk_op(DCW_AD, pa, 1'b1, out);
      if (out == DCW_WAIT) begin
        waits++;
        if (waits > WalkWaitBound) return;
        walk_wake();
      end else if (out != DCW_RETRY) begin
        return;
      end
    end
  endtask

  longint unsigned n_walk_faults = 0;

  task automatic walk_expect(string what, longint unsigned pa, wk_dcw_out_e want,
                             int unsigned min_waits);
    wk_dcw_out_e out;
    int unsigned waits;
    walk_ad(pa, out, waits);
    if (out != want || waits < min_waits) begin
      walker.fail($sformatf(
                  "%s: A/D update of %h answered %s after %0d DCW_WAIT, expected %s %s",
                  what,
                  pa,
                  out.name(),
                  waits,
                  want.name(),
                  min_waits > 0 ? "after a wait" : ""
                  ));
    end
    if (out == DCW_FAULT) n_walk_faults++;
  endtask

  task automatic walk_ad_fill_err();
    longint unsigned bad_slv;
    longint unsigned bad_dec;
    longint unsigned good;
    wk_dcw_out_e out;
    dc_pf_en = 1'b0;
    bad_slv = stim.fill_err_line(0) + 64'(8 * tb_rng.range(0, 7));
    bad_dec = stim.fill_err_line(1) + 64'(8 * tb_rng.range(0, 7));
    good = ColdBase + (64'(tb_rng.range(0, 255)) << LINE_OFF_W) + 64'(8 * tb_rng.range(0, 7));
    repeat (8) @(posedge clk_core);
    walk_expect("fill error (SLVERR)", bad_slv, DCW_FAULT, 1);
    walk_expect("good line after a fault", good, DCW_DONE, 0);
    // a record left by a wait, then a PTE read of another line: the update allocates again
    walk_op(DCW_AD, bad_dec, 1'b1, out);
    if (out != DCW_WAIT) walker.fail($sformatf("first A/D update of %h: %s", bad_dec, out.name()));
    walk_wake();
    walk_op(DCW_RD, good, 1'b0, out);
    if (out != DCW_DATA || walker.rsp.data !== lsu.ref_word(good)) begin
      walker.fail($sformatf(
                  "PTE read of %h: %s data %h, reference %h",
                  good,
                  out.name(),
                  walker.rsp.data,
                  lsu.ref_word(
                      good
                  )
                  ));
    end
    walk_expect("fill error (DECERR) after a PTE read", bad_dec, DCW_FAULT, 1);
    // a FAIL record, then an update of a good line: answered normally, and the failing line
    // allocates again afterwards
    walk_op(DCW_AD, bad_slv, 1'b1, out);
    if (out != DCW_WAIT) walker.fail($sformatf("first A/D update of %h: %s", bad_slv, out.name()));
    walk_wake();
    repeat (40) @(posedge clk_core);
    walk_expect("good line after a failed fill", good, DCW_DONE, 0);
    walk_expect("fill error (SLVERR) again", bad_slv, DCW_FAULT, 1);
    if (n_walk_faults != 3) begin
      walker.fail($sformatf("%0d DCW_FAULT answers, expected 3", n_walk_faults));
    end
    drain();
  endtask

  // Streaming reads at 400 and 200 MHz with a slave that is always ready, never leaves a gap and
  // answers after lat AXI cycles: loads of stride bytes from fresh lines, the window as deep as
  // the load queue, offered oldest first every cycle, no other requester. Returns the R channel
  // use by the D-cache in percent and the mean line reads in flight x100 (AXI port), and the
  // mean busy MSHRs x100 (the cache's answers). A sparse stream (window, offer) offers fewer
  // loads at a time and in fewer cycles.
  task automatic stream(int unsigned lat, longint signed stride, int unsigned lines, bit pf,
                        output int unsigned bw_pct, output int unsigned open_x100,
                        output int unsigned occ_x100, output int unsigned occ_max,
                        input int unsigned window = wk_cfg_pkg::LQ_ENTRIES,
                        input int unsigned offer = 100);
    longint unsigned axi_span;
    longint unsigned pf_before;
    longint unsigned abs_stride;
    abs_stride = stride < 0 ? 64'(-stride) : 64'(stride);
    profile_locked = 1;
    axi_clk_nominal = 1;
    profile.name = "stream";
    profile.ready_pct = 100;
    profile.gap_pct = 0;
    profile.lat_min = lat;
    profile.lat_max = lat;
    profile.interleave = 0;
    profile.w_before_aw = 0;
    dev.enable = 0;
    side.enable = 0;
    core_cycles(50);
    lsu.window_max = window;
    lsu.offer_pct = offer;
    lsu.oldest_pct = 100;
    lsu.kill_pct = 0;
    stim.stream_mode = 1;
    stim.stream_stride = 64'(stride);
    // fresh lines: pages no stream has read, started at the top for a descending stream
    stim.stream_pa = stream_fresh;
    if (stride < 0) stim.stream_pa += 64'(lines) * 64 - 64'(abs_stride);
    stream_fresh += 64'(lines) * 64 + 64'h2000;
    dc_pf_en = pf;
    pf_before = lsu.n_pf_alloc;
    bw_started = 0;
    bw_beats = 0;
    bw_open = 0;
    bw_open_max = 0;
    bw_open_sum = 0;
    lsu.occ_sum = 0;
    lsu.occ_cycles = 0;
    lsu.occ_max = 0;
    bw_on = 1;
    lsu.measure = 1;
    lsu.ops_left = 64'(lines) * 64 / abs_stride;
    while (!lsu.idle() || lsu.ops_left > 0) @(posedge clk_core);
    lsu.measure = 0;
    dc_pf_en = 1'b0;
    core_cycles(20);
    bw_on = 0;
    stim.stream_mode = 0;
    if (!pf && lsu.n_pf_alloc != pf_before) lsu.fail("stream: a prefetch with the prefetcher off");
    if (pf && lsu.n_pf_alloc == pf_before && MSHRS > 1) lsu.fail("stream: no prefetch");
    axi_span = bw_last - bw_first + 1;
    bw_pct = int'(bw_beats * 100 / axi_span);
    open_x100 = int'((bw_open_sum_last - bw_open_sum_first) * 100 / axi_span);
    occ_x100 = int'(lsu.occ_sum * 100 / (lsu.occ_cycles == 0 ? 1 : lsu.occ_cycles));
    occ_max = lsu.occ_max;
    // prefetches may read up to PfDist lines past the stream's end, inside its page
    if (bw_beats < 64'(lines) * 4 || bw_beats > 64'(lines + (pf ? 8 : 0)) * 4) begin
      lsu.fail($sformatf("stream: %0d R beats for %0d line fills", bw_beats, lines));
    end
    $display("[dcache tb] stream latency %0d stride %0d prefetch %0d: %0d beats in %0d AXI", lat,
             stride, pf, bw_beats, axi_span);
    $display("[dcache tb]   cycles, %0d prefetches", lsu.n_pf_alloc - pf_before);
    $display("[dcache tb]   flight %0d.%02d (max %0d), busy MSHRs %0d.%02d (max %0d)",
             open_x100 / 100, open_x100 % 100, bw_open_max, occ_x100 / 100, occ_x100 % 100,
             occ_max);
    profile_locked  = 0;
    axi_clk_nominal = 0;
  endtask

  task automatic measurements();
    int unsigned bw;
    int unsigned open;
    int unsigned occ;
    int unsigned occ_max;
    int lat_80 = -1;
    longint unsigned pf_used_before;
    // The requirement's streaming read: every line missed.
    stream(StreamLatFigure, 64, 512, 0, bw, open, occ, occ_max);
    $display("FIGURE dc_stream_rd_bw_pct %0d", bw);
    $display("FIGURE dc_stream_misses_in_flight_x100 %0d", open);
    $display("FIGURE dc_stream_misses_in_flight_max %0d", bw_open_max);
    $display("FIGURE dc_stream_mshr_busy_x100 %0d", occ);
    // The same at other slave latencies: the longest at which the R channel use reaches 80 %,
    // and with every double word loaded (eight loads per line).
    foreach (StreamLat[i]) begin
      stream(StreamLat[i], 64, 256, 0, bw, open, occ, occ_max);
      $display("FIGURE dc_stream_lat%0d_rd_bw_pct %0d", StreamLat[i], bw);
      $display("FIGURE dc_stream_lat%0d_misses_in_flight_x100 %0d", StreamLat[i], open);
      $display("FIGURE dc_stream_lat%0d_mshr_busy_x100 %0d", StreamLat[i], occ);
      if (bw >= 80 && (lat_80 < 0 || int'(StreamLat[i]) > lat_80)) lat_80 = int'(StreamLat[i]);
    end
    $display("FIGURE dc_stream_max_lat_80pct %0d", lat_80);
    stream(StreamLatFigure, 8, 256, 0, bw, open, occ, occ_max);
    $display("FIGURE dc_stream_dw_rd_bw_pct %0d", bw);
    $display("FIGURE dc_stream_dw_misses_in_flight_x100 %0d", open);
    // The same with the stream prefetcher: every double word, ascending and descending, at
    // the top-level kernel's latency (8) and at 16; then ascending with the prefetcher off.
    stream(StreamLatPf, 8, 256, 1, bw, open, occ, occ_max);
    $display("FIGURE dc_stream_pf_lat%0d_rd_bw_pct %0d", StreamLatPf, bw);
    $display("FIGURE dc_stream_pf_lat%0d_misses_in_flight_x100 %0d", StreamLatPf, open);
    $display("FIGURE dc_stream_pf_lat%0d_mshr_busy_x100 %0d", StreamLatPf, occ);
    stream(StreamLatPf, -8, 256, 1, bw, open, occ, occ_max);
    $display("FIGURE dc_stream_pf_desc_lat%0d_rd_bw_pct %0d", StreamLatPf, bw);
    $display("FIGURE dc_stream_pf_desc_lat%0d_mshr_busy_x100 %0d", StreamLatPf, occ);
    stream(StreamLatFigure, 8, 256, 1, bw, open, occ, occ_max);
    $display("FIGURE dc_stream_pf_lat%0d_rd_bw_pct %0d", StreamLatFigure, bw);
    $display("FIGURE dc_stream_pf_lat%0d_mshr_busy_x100 %0d", StreamLatFigure, occ);
    stream(StreamLatPf, 8, 128, 0, bw, open, occ, occ_max);
    $display("FIGURE dc_stream_pf_off_lat%0d_rd_bw_pct %0d", StreamLatPf, bw);
    // A sparse stream (one load per line, one at a time, offered in 3 % of the cycles): an MSHR
    // is free between its demand misses, so the prefetcher allocates the next lines and demand
    // uses them, with a single MSHR as well (a dense stream keeps a demand miss waiting for it).
    pf_used_before = lsu.n_pf_hit_evt;
    stream(StreamLatPf, 64, 64, 1, bw, open, occ, occ_max, 1, 3);
    $display("FIGURE dc_stream_sparse_pf_used %0d", lsu.n_pf_hit_evt - pf_used_before);
    if (lsu.n_pf_hit_evt == pf_used_before) lsu.fail("sparse stream: no prefetched line used");
    $display("FIGURE dc_clean_one_dirty_first_wb_cycles %0d", fig_clean_first_wb);
    $display("FIGURE dc_clean_no_dirty_cycles %0d", fig_clean_empty);
  endtask

  initial begin
    int unsigned total_errors;
    if (!$value$plusargs("ops=%d", ops_per_phase)) ops_per_phase = 6000;
    void'($value$plusargs("store_retry_wait=%d", forced_retry_wait));
    axi_mem = new();
    errmap = new();
    profile = new();
    axi_check = new();
    stim = new(seed);
    stim.build_errmap(errmap);
    lsu = new(seed, stim, errmap, axi_check, axi_mem);
    walker = new(lsu);
    dev = new(seed, lsu.ref_done, errmap, axi_check);
    side = new(seed, axi_mem, errmap, axi_check);
    buserr = new(seed);
    $display("[dcache tb] %s: %0d sets, %0d ways, %0d MSHRs, %0d write-back entries, seed %0d",
             wk_cfg_pkg::CFG_NAME, DC_SETS, WAYS, MSHRS, WBB, seed);
    // Flops start from random values and an asynchronous reset only acts at its edge in
    // simulation: the checkers are enabled once every flop has seen a clock edge in reset.
    $assertoff;
    repeat (4) @(posedge clk_axi);
    repeat (4) @(posedge clk_core);
    $asserton;
    #(10ns + 1ps);
    rst_axi_ext_n  = 1'b1;
    rst_core_ext_n = 1'b1;
    rst_dm_ext_n   = 1'b1;
    while (!(rst_core_n && rst_axi_n && rst_biu_n)) @(posedge clk_core);

    traffic(ops_per_phase);
    reset_under_traffic();
    traffic(ops_per_phase);
    drain();
    clean_skip();
    walk_ad_fill_err();
    pmp_stream();
    measurements();
    drain();

    lsu.final_check(dc_pmu_busy);
    lsu.cover_check();
    if (axi_check.pending() != 0) begin
      axi_check.fail($sformatf("%0d expected transactions never seen", axi_check.pending()));
    end
    lsu.summary();
    $display("[dcache tb] device: %0d reads, %0d writes (%0d errors); I-cache reads %0d, PTE",
             dev.n_reads, dev.n_writes, dev.n_errs, side.n_ic_reads);
    $display("[dcache tb]   reads %0d (%0d errors)", side.n_walks, side.n_err);
    $display("[dcache tb] walker port: %0d ops, %0d DCW_FAULT answers", walker.n_ops,
             n_walk_faults);
    $display("[dcache tb] AXI: %0d R beats (%0d error), %0d B (%0d error), %0d out of order,",
             axi_check.r_beats, axi_check.r_err_beats, axi_check.b_resps, axi_check.b_errs,
             axi_check.reordered);
    $display("[dcache tb]   %0d interleaved, %0d W beats before their address; %0d phases,",
             axi_check.interleaved, axi_check.w_before_aw, profile_phases);
    $display("[dcache tb]   AXI half period %0d..%0d ps; %0d resets; %0d core cycles",
             axi_half_min_seen, axi_half_max_seen, resets, core_cycle);
    $display("[dcache tb] bus-error status: %0d records, %0d overflows, %0d clears, %0d reads",
             buserr.n_records, buserr.n_overflows, buserr.n_clears, buserr.n_reads);
    if (buserr.n_records == 0 || buserr.n_clears == 0) begin
      lsu.fail("cover: no bus-error status record and clear");
    end
    if (axi_check.reordered == 0 || axi_check.interleaved == 0 || axi_check.w_before_aw == 0 ||
        axi_check.r_err_beats == 0 || axi_check.b_errs == 0) begin
      lsu.fail("cover: no reordered, interleaved, early-data or error AXI response");
    end
    if (resets == 0 || axi_half_min_seen >= CoreHalfPs || axi_half_max_seen <= 2 * CoreHalfPs) begin
      lsu.fail("cover: no reset under traffic, or the clock ratio did not cross 1 and 2");
    end
    total_errors = walker.errors + lsu.errors + dev.errors + side.errors + axi_check.errors
        + buserr.errors;
    if (total_errors != 0) $fatal(1, "[dcache tb] FAIL: %0d errors", total_errors);
    $display("[dcache tb] PASS");
    $finish;
  end

endmodule
