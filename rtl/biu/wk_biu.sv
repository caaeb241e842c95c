// wk_biu: bus interface of the core (core clock domain).
// Read side: round-robin arbitration of device reads, the Debug Module's system bus reads, PTE
// reads and line fills onto AR with the fixed ID map, R beats routed back by ID. Write side:
// one engine for write-backs, device writes and system bus writes, B routed by ID, write-back
// errors reported to the CSR file. The device port carries reads and writes; the LSU keeps one
// device access outstanding at a time. Accesses in the Debug Module's window (dbg_window) go to
// the DM's window ports instead of AXI: device accesses to win_dev (response after the
// handshake, no ready), I-cache line reads to win_line (four beats, no ready; R is not taken
// meanwhile, so the beats have the I-cache fill port to themselves).
// AW and W leave through registers toward wk_axi_cdc; a granted AR is written into the
// crossing's AR FIFO at once, and R beats go from the crossing's output to the requesters
// without a register.
// Reset: rst_ni is the bus reset (the AXI reset in the core clock). A reset of the core side
// arrives as data (core_reset_i): the transactions then outstanding for core requesters are
// finished on AXI, their answers taken and dropped, and their IDs wait for those answers before
// they are issued again; the Debug Module's accesses go on. doc/biu.rst describes it.
module wk_biu
  import wk_pkg::*;
  import wk_dbg_pkg::*;
#(
    parameter int unsigned N_WALK = wk_cfg_pkg::WALKERS
) (
    input logic clk_i,
    input logic rst_ni,  // bus reset
    input logic core_reset_i,  // core side in reset (bus-domain flop)
    // I-cache line reads
    input logic ic_biu_rd_valid_i,
    output logic ic_biu_rd_ready_o,
    input wk_line_rd_req_t ic_biu_rd_req_i,
    output logic biu_ic_rd_valid_o,
    output wk_line_rd_beat_t biu_ic_rd_beat_o,
    // D-cache line reads
    input logic dc_biu_rd_valid_i,
    output logic dc_biu_rd_ready_o,
    input wk_line_rd_req_t dc_biu_rd_req_i,
    output logic biu_dc_rd_valid_o,
    output wk_line_rd_beat_t biu_dc_rd_beat_o,
    // D-cache write-backs
    input logic dc_biu_wr_valid_i,
    output logic dc_biu_wr_ready_o,
    input wk_line_wr_req_t dc_biu_wr_req_i,
    output logic biu_dc_wr_valid_o,
    output wk_line_wr_rsp_t biu_dc_wr_rsp_o,
    // Device accesses from the LSU
    input logic dc_biu_dev_valid_i,
    output logic dc_biu_dev_ready_o,
    input wk_dev_req_t dc_biu_dev_req_i,
    output logic biu_dc_dev_valid_o,
    output wk_dev_rsp_t biu_dc_dev_rsp_o,
    // Page-table walker PTE reads
    input logic [N_WALK-1:0] mmu_biu_walk_valid_i,
    output logic [N_WALK-1:0] mmu_biu_walk_ready_o,
    input wk_paddr_t [N_WALK-1:0] mmu_biu_walk_paddr_i,
    output logic [N_WALK-1:0] biu_mmu_walk_valid_o,
    output wk_dev_rsp_t [N_WALK-1:0] biu_mmu_walk_rsp_o,
    // Debug Module window: the LSU's device accesses in the window (one outstanding)
    output logic biu_dm_win_dev_valid_o,
    input logic dm_biu_win_dev_ready_i,
    output wk_dev_req_t biu_dm_win_dev_req_o,
    input logic dm_biu_win_dev_rsp_valid_i,
    input wk_dev_rsp_t dm_biu_win_dev_rsp_i,
    // Debug Module window: the I-cache's line reads in the window (one line outstanding)
    output logic biu_dm_win_line_valid_o,
    input logic dm_biu_win_line_ready_i,
    output wk_line_rd_req_t biu_dm_win_line_req_o,
    input logic dm_biu_win_line_beat_valid_i,
    input wk_line_rd_beat_t dm_biu_win_line_beat_i,
    // Debug Module system bus access, one at a time, to AXI (IDs AXI_RID_SBA, AXI_WID_SBA)
    input logic dm_biu_sba_valid_i,
    output logic biu_dm_sba_ready_o,
    input wk_dev_req_t dm_biu_sba_req_i,
    output logic biu_dm_sba_valid_o,
    output wk_sba_rsp_t biu_dm_sba_rsp_o,
    // Power controller: no system bus request is granted while high (the core is stopped)
    input logic pmu_biu_sba_hold_i,
    // Write-back error record to the CSR file
    output logic biu_csr_buserr_valid_o,
    output logic [1:0] biu_csr_buserr_resp_o,
    output logic [AXI_ID_W-1:0] biu_csr_buserr_id_o,
    output wk_paddr_t biu_csr_buserr_addr_o,
    // Status to the power controller
    output logic biu_pmu_idle_o,
    // AXI channels, core clock side of wk_axi_cdc
    output logic biu_axi_aw_valid_o,
    input logic axi_biu_aw_ready_i,
    output wk_axi_ax_t biu_axi_aw_o,
    output logic biu_axi_w_valid_o,
    input logic axi_biu_w_ready_i,
    output wk_axi_w_t biu_axi_w_o,
    input logic axi_biu_b_valid_i,
    output logic biu_axi_b_ready_o,
    input wk_axi_b_t axi_biu_b_i,
    output logic biu_axi_ar_valid_o,
    input logic axi_biu_ar_ready_i,
    output wk_axi_ax_t biu_axi_ar_o,
    input logic axi_biu_r_valid_i,
    output logic biu_axi_r_ready_o,
    input wk_axi_r_t axi_biu_r_i
);

  logic dev_rd_ready;
  logic dev_wr_ready;
  logic dev_rd_rsp_valid;
  logic dev_wr_rsp_valid;
  wk_dev_rsp_t dev_rd_rsp;
  wk_dev_rsp_t dev_wr_rsp;
  logic sba_rd_ready;
  logic sba_wr_ready;
  logic sba_rd_rsp_valid;
  logic sba_wr_rsp_valid;
  wk_sba_rsp_t sba_rd_rsp;
  wk_sba_rsp_t sba_wr_rsp;
  logic ic_axi_ready;
  logic ic_axi_valid;
  wk_line_rd_beat_t ic_axi_beat;
  logic rd_idle;
  logic wr_idle;

  // ---- Debug Module window ---------------------------------------------------------------
  // A device access or an I-cache line read whose physical address is in the window goes to
  // the DM, never to AXI. The fetch unit and the LSU reach the window only in debug mode (the
  // TLBs fault every other access to it); the D-cache never reads a window line (not
  // cacheable), and walkers and system bus accesses always go to AXI.
  logic dev_win;
  logic ic_win;
  logic win_dev_busy_q;  // a window device access is outstanding
  logic win_line_busy_q;  // a window line read is outstanding: R is not taken
  logic win_dev_orphan_q;  // the outstanding window device access predates a core reset
  logic win_line_orphan_q;  // the outstanding window line predates a core reset
  logic [1:0] win_line_mshr_q;  // the I-cache MSHR of the outstanding window line

  assign dev_win = dbg_window(dc_biu_dev_req_i.paddr[PADDR_W-1:DBG_WIN_OFF_W]);
  assign ic_win  = dbg_window(ic_biu_rd_req_i.paddr[PADDR_W-1:DBG_WIN_OFF_W]);

  // One access outstanding per window port: a second line read (two non-allocating I-cache
  // MSHRs after a redirect) waits for the last beat of the first.
  // No request is passed on while the core side is in reset.
  logic win_dev_free;
  logic win_line_free;
  assign win_dev_free = !win_dev_busy_q && !core_reset_i;
  assign win_line_free = !win_line_busy_q && !core_reset_i;
  assign biu_dm_win_dev_valid_o = dc_biu_dev_valid_i && dev_win && win_dev_free;
  assign biu_dm_win_dev_req_o = dc_biu_dev_req_i;
  assign biu_dm_win_line_valid_o = ic_biu_rd_valid_i && ic_win && win_line_free;
  assign biu_dm_win_line_req_o = ic_biu_rd_req_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_win_busy
    if (!rst_ni) begin
      win_dev_busy_q  <= 1'b0;
      win_line_busy_q <= 1'b0;
    end else begin
      if (biu_dm_win_dev_valid_o && dm_biu_win_dev_ready_i) win_dev_busy_q <= 1'b1;
      else if (dm_biu_win_dev_rsp_valid_i) win_dev_busy_q <= 1'b0;
      if (biu_dm_win_line_valid_o && dm_biu_win_line_ready_i) win_line_busy_q <= 1'b1;
      else if (dm_biu_win_line_beat_valid_i && dm_biu_win_line_beat_i.last) begin
        win_line_busy_q <= 1'b0;
      end
    end
  end

  // A window access outstanding while the core side is in reset is orphaned: the Debug Module
  // still answers it (it is not reset), and the answer is dropped.
  logic win_dev_done;
  logic win_line_done;
  assign win_dev_done  = dm_biu_win_dev_rsp_valid_i;
  assign win_line_done = dm_biu_win_line_beat_valid_i && dm_biu_win_line_beat_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_win_orphan
    if (!rst_ni) begin
      win_dev_orphan_q  <= 1'b0;
      win_line_orphan_q <= 1'b0;
    end else begin
      if (win_dev_done) win_dev_orphan_q <= 1'b0;
      else if (core_reset_i && win_dev_busy_q) win_dev_orphan_q <= 1'b1;
      if (win_line_done) win_line_orphan_q <= 1'b0;
      else if (core_reset_i && win_line_busy_q) win_line_orphan_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin : p_win_mshr
    if (biu_dm_win_line_valid_o && dm_biu_win_line_ready_i) begin
      win_line_mshr_q <= ic_biu_rd_req_i.mshr;
    end
  end

  // ---- Device port: window, AXI read or AXI write ----------------------------------------
  // The LSU keeps one device access outstanding, so at most one of the three responses is
  // valid in a cycle.
  logic win_dev_rsp_valid;
  assign win_dev_rsp_valid = dm_biu_win_dev_rsp_valid_i && !win_dev_orphan_q && !core_reset_i;
  assign dc_biu_dev_ready_o = dev_win ? (dm_biu_win_dev_ready_i && win_dev_free)
                            : dc_biu_dev_req_i.we ? dev_wr_ready : dev_rd_ready;
  assign biu_dc_dev_valid_o = dev_rd_rsp_valid || dev_wr_rsp_valid || win_dev_rsp_valid;
  assign biu_dc_dev_rsp_o = dev_rd_rsp_valid ? dev_rd_rsp
                          : dev_wr_rsp_valid ? dev_wr_rsp : dm_biu_win_dev_rsp_i;

  // ---- I-cache port: window or AXI -------------------------------------------------------
  // The window's beats carry the MSHR of their request. R is not taken while a window line is
  // outstanding (from the handshake to its last beat), so no AXI beat meets a window beat.
  logic win_line_beat_valid;
  assign win_line_beat_valid = dm_biu_win_line_beat_valid_i && !win_line_orphan_q && !core_reset_i;
  assign ic_biu_rd_ready_o   = ic_win ? (dm_biu_win_line_ready_i && win_line_free) : ic_axi_ready;
  assign biu_ic_rd_valid_o   = ic_axi_valid || win_line_beat_valid;
  always_comb begin : p_ic_beat
    biu_ic_rd_beat_o = ic_axi_beat;
    if (win_line_beat_valid) begin
      biu_ic_rd_beat_o = dm_biu_win_line_beat_i;
      biu_ic_rd_beat_o.mshr = win_line_mshr_q;
    end
  end

  // ---- System bus access of the Debug Module: one at a time, either direction ------------
  // The power controller's hold is a flop: it adds no path to the grant.
  logic sba_valid;
  logic sba_ready;

  assign sba_valid = dm_biu_sba_valid_i && !pmu_biu_sba_hold_i;
  assign sba_ready = dm_biu_sba_req_i.we ? sba_wr_ready : sba_rd_ready;

  assign biu_dm_sba_ready_o = sba_ready && !pmu_biu_sba_hold_i;
  assign biu_dm_sba_valid_o = sba_rd_rsp_valid || sba_wr_rsp_valid;
  assign biu_dm_sba_rsp_o = sba_rd_rsp_valid ? sba_rd_rsp : sba_wr_rsp;

  wk_biu_rd #(
      .N_WALK(N_WALK)
  ) u_rd (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .core_reset_i        (core_reset_i),
      .ic_biu_rd_valid_i   (ic_biu_rd_valid_i && !ic_win),
      .ic_biu_rd_ready_o   (ic_axi_ready),
      .ic_biu_rd_req_i     (ic_biu_rd_req_i),
      .biu_ic_rd_valid_o   (ic_axi_valid),
      .biu_ic_rd_beat_o    (ic_axi_beat),
      .dc_biu_rd_valid_i   (dc_biu_rd_valid_i),
      .dc_biu_rd_ready_o   (dc_biu_rd_ready_o),
      .dc_biu_rd_req_i     (dc_biu_rd_req_i),
      .biu_dc_rd_valid_o   (biu_dc_rd_valid_o),
      .biu_dc_rd_beat_o    (biu_dc_rd_beat_o),
      .dev_rd_valid_i      (dc_biu_dev_valid_i && !dev_win && !dc_biu_dev_req_i.we),
      .dev_rd_ready_o      (dev_rd_ready),
      .dev_rd_req_i        (dc_biu_dev_req_i),
      .dev_rd_rsp_valid_o  (dev_rd_rsp_valid),
      .dev_rd_rsp_o        (dev_rd_rsp),
      .sba_rd_valid_i      (sba_valid && !dm_biu_sba_req_i.we),
      .sba_rd_ready_o      (sba_rd_ready),
      .sba_rd_req_i        (dm_biu_sba_req_i),
      .sba_rd_rsp_valid_o  (sba_rd_rsp_valid),
      .sba_rd_rsp_o        (sba_rd_rsp),
      .mmu_biu_walk_valid_i(mmu_biu_walk_valid_i),
      .mmu_biu_walk_ready_o(mmu_biu_walk_ready_o),
      .mmu_biu_walk_paddr_i(mmu_biu_walk_paddr_i),
      .biu_mmu_walk_valid_o(biu_mmu_walk_valid_o),
      .biu_mmu_walk_rsp_o  (biu_mmu_walk_rsp_o),
      .biu_axi_ar_valid_o  (biu_axi_ar_valid_o),
      .axi_biu_ar_ready_i  (axi_biu_ar_ready_i),
      .biu_axi_ar_o        (biu_axi_ar_o),
      .axi_biu_r_valid_i   (axi_biu_r_valid_i),
      .biu_axi_r_ready_o   (biu_axi_r_ready_o),
      .axi_biu_r_i         (axi_biu_r_i),
      .r_stall_i           (win_line_busy_q),
      .rd_idle_o           (rd_idle)
  );

  wk_biu_wr u_wr (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .core_reset_i          (core_reset_i),
      .dc_biu_wr_valid_i     (dc_biu_wr_valid_i),
      .dc_biu_wr_ready_o     (dc_biu_wr_ready_o),
      .dc_biu_wr_req_i       (dc_biu_wr_req_i),
      .biu_dc_wr_valid_o     (biu_dc_wr_valid_o),
      .biu_dc_wr_rsp_o       (biu_dc_wr_rsp_o),
      .dev_wr_valid_i        (dc_biu_dev_valid_i && !dev_win && dc_biu_dev_req_i.we),
      .dev_wr_ready_o        (dev_wr_ready),
      .dev_wr_req_i          (dc_biu_dev_req_i),
      .dev_wr_rsp_valid_o    (dev_wr_rsp_valid),
      .dev_wr_rsp_o          (dev_wr_rsp),
      .sba_wr_valid_i        (sba_valid && dm_biu_sba_req_i.we),
      .sba_wr_ready_o        (sba_wr_ready),
      .sba_wr_req_i          (dm_biu_sba_req_i),
      .sba_wr_rsp_valid_o    (sba_wr_rsp_valid),
      .sba_wr_rsp_o          (sba_wr_rsp),
      .biu_csr_buserr_valid_o(biu_csr_buserr_valid_o),
      .biu_csr_buserr_resp_o (biu_csr_buserr_resp_o),
      .biu_csr_buserr_id_o   (biu_csr_buserr_id_o),
      .biu_csr_buserr_addr_o (biu_csr_buserr_addr_o),
      .biu_axi_aw_valid_o    (biu_axi_aw_valid_o),
      .axi_biu_aw_ready_i    (axi_biu_aw_ready_i),
      .biu_axi_aw_o          (biu_axi_aw_o),
      .biu_axi_w_valid_o     (biu_axi_w_valid_o),
      .axi_biu_w_ready_i     (axi_biu_w_ready_i),
      .biu_axi_w_o           (biu_axi_w_o),
      .axi_biu_b_valid_i     (axi_biu_b_valid_i),
      .biu_axi_b_ready_o     (biu_axi_b_ready_o),
      .axi_biu_b_i           (axi_biu_b_i),
      .wr_idle_o             (wr_idle)
  );

  assign biu_pmu_idle_o = rd_idle && wr_idle && !win_dev_busy_q && !win_line_busy_q;

endmodule
