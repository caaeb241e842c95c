// tb_lsu_smoke: bring-up test of the load-store unit with its L1 data cache. wk_lsu and
// wk_dcache as in the core, the core model around them (dispatch, issue, ROB, reference
// memory) and the line, write-back and device memory model; bound checkers on. Passes when the
// run ends with no error and every check of the models held; prints the measured load-to-use.
module tb_lsu_smoke;

  import wk_cfg_pkg::*;
  import wk_pkg::*;
  import wk_lsu_pkg::*;
  import wk_dc_pkg::*;
  import wk_mmu_pkg::*;

  localparam int unsigned NOps = 60000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  // ---- Core side
  logic             [    DECODE_W-1:0] dis_lsu_valid;
  wk_uop_t          [    DECODE_W-1:0] dis_lsu_uop;
  wk_lq_ptr_t                          lsu_dis_lq_tail;
  wk_sq_ptr_t                          lsu_dis_sq_tail;
  logic             [    LQ_CNT_W-1:0] lsu_dis_lq_free;
  logic             [    SQ_CNT_W-1:0] lsu_dis_sq_free;
  wk_exec_req_t                        isu_lsu_req;
  wk_std_t                             isu_lsu_std;
  wk_wb_t                              lsu_isu_wb;
  wk_load_spec_t                       lsu_isu_load_spec;
  wk_wakeup_t                          lsu_isu_wakeup;
  wk_complete_t     [             1:0] lsu_rob_complete;
  logic             [COMMIT_CNT_W-1:0] rob_lsu_commit_loads;
  logic             [COMMIT_CNT_W-1:0] rob_lsu_commit_stores;
  wk_rob_ptr_t                         rob_lsu_head;
  logic                                rob_lsu_head_valid;
  logic                                lsu_rob_sq_empty;
  logic                                rob_lsu_dclean_req;
  logic                                lsu_rob_dclean_done;
  logic                                lsu_rob_replay_valid;
  wk_rob_ptr_t                         lsu_rob_replay_ptr;
  logic                                lsu_csr_buserr_valid;
  wk_paddr_t                           lsu_csr_buserr_addr;
  wk_br_update_t                       exu_br_update;
  wk_flush_t                           rob_flush;
  wk_csr_state_t                       csr_lsu_state;
  logic                                pmu_lsu_dclean_req;
  logic                                lsu_pmu_dclean_done;
  logic                                lsu_pmu_busy;
  // ---- LSU to D-cache
  logic                                lsu_dc_req_valid;
  wk_dc_req_t                          lsu_dc_req;
  logic                                lsu_dc_req_gnt;
  wk_paddr_t                           lsu_dc_paddr_m2;
  logic                                lsu_dc_kill_m2;
  wk_dc_rsp_t                          dc_lsu_rsp_m3;
  logic             [            63:0] dc_lsu_rdata_m3;
  logic             [            63:0] dc_lsu_fbdata_m3;
  wk_dc_done_t                         dc_lsu_done;
  wk_dc_fill_t                         dc_lsu_fill;
  logic             [DCACHE_MSHRS-1:0] dc_lsu_mshr_free;
  logic             [DCACHE_MSHRS-1:0] dc_lsu_mshr_err;
  logic                                dc_lsu_mshr_avail;
  logic                                lsu_dc_clean_req;
  logic                                dc_lsu_clean_done;
  wk_events_t                          dc_csr_events;
  logic                                dc_pmu_busy;
  // ---- DTLB port: Bare translation, as the MMU's DTLB gives it in M mode
  wk_tlb_req_t                         dtlb_req;
  wk_tlb_rsp_t                         dtlb_rsp;
  // ---- Bus side
  logic                                dc_biu_rd_valid;
  logic                                dc_biu_rd_ready;
  wk_line_rd_req_t                     dc_biu_rd_req;
  logic                                biu_dc_rd_valid;
  wk_line_rd_beat_t                    biu_dc_rd_beat;
  logic                                dc_biu_wr_valid;
  logic                                dc_biu_wr_ready;
  wk_line_wr_req_t                     dc_biu_wr_req;
  logic                                biu_dc_wr_valid;
  wk_line_wr_rsp_t                     biu_dc_wr_rsp;
  logic                                dc_biu_dev_valid;
  logic                                dc_biu_dev_ready;
  wk_dev_req_t                         dc_biu_dev_req;
  logic                                biu_dc_dev_valid;
  wk_dev_rsp_t                         biu_dc_dev_rsp;
  int unsigned                         n_reads;
  int unsigned                         n_writebacks;
  int unsigned                         n_dev;
  logic                                done;
  int unsigned                         errors;

  always_comb begin
    dtlb_rsp              = '0;
    dtlb_rsp.paddr        = dtlb_req.vaddr[PADDR_W-1:0];
    dtlb_rsp.access_fault = (dtlb_req.vaddr[VADDR_W-1:PADDR_W] != '0);
  end

  wk_lsu u_lsu (
      .clk_i                  (clk),
      .clk_lsq_i              (clk),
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
      .lsu_csr_buserr_valid_o (lsu_csr_buserr_valid),
      .lsu_csr_buserr_addr_o  (lsu_csr_buserr_addr),
      .exu_br_update_i        (exu_br_update),
      .rob_flush_i            (rob_flush),
      .csr_lsu_state_i        (csr_lsu_state),
      .pmu_lsu_dclean_req_i   (pmu_lsu_dclean_req),
      .lsu_pmu_dclean_done_o  (lsu_pmu_dclean_done),
      .lsu_pmu_busy_o         (lsu_pmu_busy),
      .lsu_mmu_dtlb_req_o     (dtlb_req),
      .mmu_lsu_dtlb_rsp_i     (dtlb_rsp),
      .lsu_mmu_sfence_valid_o (),
      .lsu_mmu_sfence_o       (),
      .lsu_pmu_lsq_busy_o     (),
      .lsu_dc_req_valid_o     (lsu_dc_req_valid),
      .lsu_dc_req_o           (lsu_dc_req),
      .lsu_dc_req_gnt_i       (lsu_dc_req_gnt),
      .lsu_dc_paddr_m2_o      (lsu_dc_paddr_m2),
      .lsu_dc_kill_m2_o       (lsu_dc_kill_m2),
      .dc_lsu_rsp_m3_i        (dc_lsu_rsp_m3),
      .dc_lsu_rdata_m3_i      (dc_lsu_rdata_m3),
      .dc_lsu_fbdata_m3_i     (dc_lsu_fbdata_m3),
      .dc_lsu_done_i          (dc_lsu_done),
      .dc_lsu_fill_i          (dc_lsu_fill),
      .dc_lsu_mshr_free_i     (dc_lsu_mshr_free),
      .dc_lsu_mshr_err_i      (dc_lsu_mshr_err),
      .dc_lsu_mshr_avail_i    (dc_lsu_mshr_avail),
      .lsu_dc_clean_req_o     (lsu_dc_clean_req),
      .dc_lsu_clean_done_i    (dc_lsu_clean_done),
      .dc_biu_dev_valid_o     (dc_biu_dev_valid),
      .dc_biu_dev_ready_i     (dc_biu_dev_ready),
      .dc_biu_dev_req_o       (dc_biu_dev_req),
      .biu_dc_dev_valid_i     (biu_dc_dev_valid),
      .biu_dc_dev_rsp_i       (biu_dc_dev_rsp)
  );

  wk_dcache u_dcache (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .lsu_dc_req_valid_i (lsu_dc_req_valid),
      .lsu_dc_req_i       (lsu_dc_req),
      .lsu_dc_req_gnt_o   (lsu_dc_req_gnt),
      .lsu_dc_paddr_m2_i  (lsu_dc_paddr_m2),
      .lsu_dc_kill_m2_i   (lsu_dc_kill_m2),
      .dc_lsu_rsp_m3_o    (dc_lsu_rsp_m3),
      .dc_lsu_rdata_m3_o  (dc_lsu_rdata_m3),
      .dc_lsu_fbdata_m3_o (dc_lsu_fbdata_m3),
      .dc_lsu_done_o      (dc_lsu_done),
      .dc_lsu_fill_o      (dc_lsu_fill),
      .dc_lsu_mshr_free_o (dc_lsu_mshr_free),
      .dc_lsu_mshr_err_o  (dc_lsu_mshr_err),
      .dc_lsu_mshr_avail_o(dc_lsu_mshr_avail),
      .lsu_dc_clean_req_i (lsu_dc_clean_req),
      .dc_lsu_clean_done_o(dc_lsu_clean_done),
      .dc_biu_rd_valid_o  (dc_biu_rd_valid),
      .dc_biu_rd_ready_i  (dc_biu_rd_ready),
      .dc_biu_rd_req_o    (dc_biu_rd_req),
      .biu_dc_rd_valid_i  (biu_dc_rd_valid),
      .biu_dc_rd_beat_i   (biu_dc_rd_beat),
      .dc_biu_wr_valid_o  (dc_biu_wr_valid),
      .dc_biu_wr_ready_i  (dc_biu_wr_ready),
      .dc_biu_wr_req_o    (dc_biu_wr_req),
      .biu_dc_wr_valid_i  (biu_dc_wr_valid),
      .biu_dc_wr_rsp_i    (biu_dc_wr_rsp),
      .csr_dc_pf_en_i     (1'b1),
      .dc_csr_events_o    (dc_csr_events),
      .dc_csr_occ_o       (),
      .dc_pmu_busy_o      (dc_pmu_busy)
  );

  lsu_smoke_mem u_mem (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .dc_biu_rd_valid_i (dc_biu_rd_valid),
      .dc_biu_rd_ready_o (dc_biu_rd_ready),
      .dc_biu_rd_req_i   (dc_biu_rd_req),
      .biu_dc_rd_valid_o (biu_dc_rd_valid),
      .biu_dc_rd_beat_o  (biu_dc_rd_beat),
      .dc_biu_wr_valid_i (dc_biu_wr_valid),
      .dc_biu_wr_ready_o (dc_biu_wr_ready),
      .dc_biu_wr_req_i   (dc_biu_wr_req),
      .biu_dc_wr_valid_o (biu_dc_wr_valid),
      .biu_dc_wr_rsp_o   (biu_dc_wr_rsp),
      .dc_biu_dev_valid_i(dc_biu_dev_valid),
      .dc_biu_dev_ready_o(dc_biu_dev_ready),
      .dc_biu_dev_req_i  (dc_biu_dev_req),
      .biu_dc_dev_valid_o(biu_dc_dev_valid),
      .biu_dc_dev_rsp_o  (biu_dc_dev_rsp),
      .n_reads_o         (n_reads),
      .n_writebacks_o    (n_writebacks),
      .n_dev_o           (n_dev)
  );

  lsu_smoke_core #(
      .N_OPS(NOps)
  ) u_core (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .dis_lsu_valid_o        (dis_lsu_valid),
      .dis_lsu_uop_o          (dis_lsu_uop),
      .lsu_dis_lq_tail_i      (lsu_dis_lq_tail),
      .lsu_dis_sq_tail_i      (lsu_dis_sq_tail),
      .lsu_dis_lq_free_i      (lsu_dis_lq_free),
      .lsu_dis_sq_free_i      (lsu_dis_sq_free),
      .isu_lsu_req_o          (isu_lsu_req),
      .isu_lsu_std_o          (isu_lsu_std),
      .lsu_isu_wb_i           (lsu_isu_wb),
      .lsu_isu_load_spec_i    (lsu_isu_load_spec),
      .lsu_isu_wakeup_i       (lsu_isu_wakeup),
      .lsu_rob_complete_i     (lsu_rob_complete),
      .rob_lsu_commit_loads_o (rob_lsu_commit_loads),
      .rob_lsu_commit_stores_o(rob_lsu_commit_stores),
      .rob_lsu_head_o         (rob_lsu_head),
      .rob_lsu_head_valid_o   (rob_lsu_head_valid),
      .lsu_rob_sq_empty_i     (lsu_rob_sq_empty),
      .rob_lsu_dclean_req_o   (rob_lsu_dclean_req),
      .lsu_rob_dclean_done_i  (lsu_rob_dclean_done),
      .pmu_lsu_dclean_req_o   (pmu_lsu_dclean_req),
      .lsu_pmu_dclean_done_i  (lsu_pmu_dclean_done),
      .lsu_rob_replay_valid_i (lsu_rob_replay_valid),
      .lsu_rob_replay_ptr_i   (lsu_rob_replay_ptr),
      .exu_br_update_o        (exu_br_update),
      .rob_flush_o            (rob_flush),
      .csr_lsu_state_o        (csr_lsu_state),
      .lsu_pmu_busy_i         (lsu_pmu_busy),
      .n_dev_i                (n_dev),
      .done_o                 (done),
      .errors_o               (errors)
  );

  // Coverage of the mechanisms: counted from the design's internal signals (observation only)
  int unsigned cov_fwd;
  int unsigned cov_wait_addr;
  int unsigned cov_wait_data;
  int unsigned cov_wait_leave;
  int unsigned cov_fillbuf;
  int unsigned cov_wbb_serve;
  int unsigned cov_preempt;
  int unsigned cov_drain_retry;
  int unsigned cov_amo;
  int unsigned cov_sc_ok;
  int unsigned cov_clean;
  int unsigned cov_bus_lost;
  int unsigned cov_fill_err;
  int unsigned cov_full_held;  // LQ or SQ full while the ROB head load waits for a store
  logic        head_held;
  always_comb begin
    head_held = 1'b0;
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      if (u_lsu.u_lq.live[e] && u_lsu.u_lq.rob_ptr_q[e] == rob_lsu_head && rob_lsu_head_valid
          && u_lsu.u_lq.state_q[e] == LQ_WAIT_ST)
        head_held = 1'b1;
    end
  end
  always @(posedge clk) begin
    if (!rst_n) begin
      cov_fwd <= 0;
      cov_wait_addr <= 0;
      cov_wait_data <= 0;
      cov_wait_leave <= 0;
      cov_fillbuf <= 0;
      cov_wbb_serve <= 0;
      cov_preempt <= 0;
      cov_drain_retry <= 0;
      cov_amo <= 0;
      cov_sc_ok <= 0;
      cov_clean <= 0;
      cov_bus_lost <= 0;
      cov_fill_err <= 0;
      cov_full_held <= 0;
    end else begin
      if (u_lsu.lq_m3.we && u_lsu.u_pipe.m3a_srch.kind == wk_lsu_pkg::SRCH_FWD
          && u_lsu.u_pipe.u_m3.m3a_is_ld)
        cov_fwd <= cov_fwd + 1;
      if (u_lsu.lq_m3.we && u_lsu.lq_m3.state == LQ_WAIT_ST) begin
        case (u_lsu.lq_m3.wait_kind)
          WAIT_ADDR: cov_wait_addr <= cov_wait_addr + 1;
          WAIT_DATA: cov_wait_data <= cov_wait_data + 1;
          default:   cov_wait_leave <= cov_wait_leave + 1;
        endcase
      end
      if (dc_lsu_rsp_m3.valid && dc_lsu_rsp_m3.outcome == DC_FILLBUF)
        cov_fillbuf <= cov_fillbuf + 1;
      if (u_dcache.u_mshr.wbb_chk && u_dcache.wbb_look_hit) cov_wbb_serve <= cov_wbb_serve + 1;
      if (u_dcache.rd_preempt) cov_preempt <= cov_preempt + 1;
      if (u_lsu.dr_rsp && dc_lsu_rsp_m3.outcome != DC_HIT) cov_drain_retry <= cov_drain_retry + 1;
      if (dc_lsu_done.valid && dc_lsu_done.atomic && u_lsu.u_amo.op_q != OP_SC)
        cov_amo <= cov_amo + 1;
      if (dc_lsu_done.valid && dc_lsu_done.atomic && u_lsu.u_amo.op_q == OP_SC)
        cov_sc_ok <= cov_sc_ok + 1;
      if (u_dcache.clean_gnt) cov_clean <= cov_clean + 1;
      if (u_lsu.late_claim) cov_bus_lost <= cov_bus_lost + 1;
      if (dc_lsu_fill.valid && dc_lsu_fill.err) cov_fill_err <= cov_fill_err + 1;
      if (head_held && (lsu_dis_lq_free == '0 || lsu_dis_sq_free == '0))
        cov_full_held <= cov_full_held + 1;
    end
  end

  // Miss events counted by the performance-event output
  int unsigned n_miss_evt;
  always @(posedge clk) begin
    if (!rst_n) n_miss_evt <= 0;
    // a line read comes from a demand miss or from a stream prefetch
    else if (dc_csr_events[int'(EVT_DCACHE_MISS)] || dc_csr_events[int'(EVT_DC_PF_ISSUE)]) begin
      n_miss_evt <= n_miss_evt + 1;
    end
  end

  initial begin
    @(posedge rst_n);
    wait (done === 1'b1);
    @(posedge clk);
    $display("lsu_smoke: %0d line reads, %0d write-backs, %0d device accesses, %0d miss and %s",
             n_reads, n_writebacks, n_dev, n_miss_evt, "prefetch events");
    $display("lsu_smoke: forwards %0d, waits for address %0d / data %0d / partial overlap %0d",
             cov_fwd, cov_wait_addr, cov_wait_data, cov_wait_leave);
    $display("lsu_smoke: fill-buffer hits %0d, write-back-buffer hits %0d", cov_fillbuf,
             cov_wbb_serve);
    $display("lsu_smoke: bank preemptions %0d, drain refusals %0d", cov_preempt, cov_drain_retry);
    $display("lsu_smoke: AMOs %0d, successful SCs %0d, clean reads %0d", cov_amo, cov_sc_ok,
             cov_clean);
    $display("lsu_smoke: bus slots lost %0d, error beats %0d", cov_bus_lost, cov_fill_err);
    $display("lsu_smoke: cycles with a full LQ or SQ and the ROB head load waiting for a store %0d",
             cov_full_held);
    if (cov_fwd == 0 || cov_wait_addr == 0 || cov_wait_data == 0 || cov_wait_leave == 0
        || cov_fillbuf == 0 || cov_amo == 0 || cov_sc_ok == 0 || cov_clean == 0
        || cov_fill_err == 0 || cov_preempt == 0 || cov_full_held == 0) begin
      $display("ERROR lsu_smoke: a mechanism was not exercised");
      $fatal(1, "lsu_smoke FAILED");
    end
    if (n_miss_evt < n_reads) begin
      $display("ERROR lsu_smoke: miss events %0d fewer than line reads %0d", n_miss_evt, n_reads);
      $fatal(1, "lsu_smoke FAILED");
    end
    if (errors != 0) $fatal(1, "lsu_smoke FAILED with %0d errors", errors);
    $display("lsu_smoke PASSED");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "lsu_smoke: time limit");
  end

  // Debug trace of the drain, on request
  always @(posedge clk) begin
    if ($test$plusargs("trace_drain") && rst_n) begin
      if (u_lsu.dr_take) $display("%0t drain offer taken sq %0d", $time, u_lsu.dr.idx);
      if (u_lsu.dr_rsp)
        $display(
            "%0t drain rsp sq %0d outcome %0d", $time, u_lsu.dr_rsp_idx, dc_lsu_rsp_m3.outcome
        );
      if (dc_lsu_done.valid)
        $display("%0t done sq %0d atomic %0d", $time, dc_lsu_done.sq_idx, dc_lsu_done.atomic);
      if (u_dcache.u_pipe.m3_stwrite_fail) $display("%0t m3 stwrite fail", $time);
      if (rob_flush.valid) $display("%0t flush", $time);
      if (exu_br_update.valid && exu_br_update.mispredict)
        $display(
            "%0t mispredict rob %0d lq %0d sq %0d tag %0d",
            $time,
            exu_br_update.rob_ptr,
            exu_br_update.lq_ptr,
            exu_br_update.sq_ptr,
            exu_br_update.br_tag
        );
      if (exu_br_update.valid && !exu_br_update.mispredict)
        $display("%0t resolve tag %0d", $time, exu_br_update.br_tag);
      if (u_lsu.lq_lw_take)
        $display(
            "%0t late take lq %0d rob %0d state %0d mask %b",
            $time,
            u_lsu.lq_lw_idx,
            u_lsu.lq_rd.rob_ptr,
            u_lsu.lq_rd.state,
            u_lsu.lq_rd.br_mask
        );
      if (u_lsu.at_res_take)
        $display("%0t late take atomic rob %0d", $time, u_lsu.at_res_cpl.rob_ptr);
      if (u_lsu.lq_m3.we)
        $display(
            "%0t lq m3 write lq %0d state %0d first %0d",
            $time,
            u_lsu.lq_m3.idx,
            u_lsu.lq_m3.state,
            u_lsu.lq_m3.first
        );
      if (isu_lsu_req.valid)
        $display(
            "%0t issue %s rob %0d lq %0d",
            $time,
            isu_lsu_req.uop.op.name(),
            isu_lsu_req.uop.rob_ptr,
            isu_lsu_req.uop.lq_ptr
        );
      for (int d = 0; d < DECODE_W; d++)
      if (dis_lsu_valid[d])
        $display(
            "%0t dispatch %s rob %0d lq %0d sq %0d mask %b",
            $time,
            dis_lsu_uop[d].op.name(),
            dis_lsu_uop[d].rob_ptr,
            dis_lsu_uop[d].lq_ptr,
            dis_lsu_uop[d].sq_ptr,
            dis_lsu_uop[d].br_mask
        );
    end
  end

  // Debug dump of the queues (called by the core model when it sees a hang)
  task automatic dump_state();
    begin
      for (int e = 0; e < LQ_ENTRIES; e++) begin
        $display("LQ %0d state %0d", e, u_lsu.u_lq.state_q[e]);
      end
      for (int e = 0; e < SQ_ENTRIES; e++) begin
        $display("SQ %0d addr %0d data %0d line %0d compl %0d acc %0d wr %0d dev %0d at %0d", e,
                 u_lsu.u_sq.addr_valid_q[e], u_lsu.u_sq.data_valid_q[e], u_lsu.u_sq.line_q[e],
                 u_lsu.u_sq.completed_q[e], u_lsu.u_sq.accepted_q[e], u_lsu.u_sq.written_q[e],
                 u_lsu.u_sq.device_q[e], u_lsu.u_sq.atomic_q[e]);
      end
      $display("SQ head %0d drain %0d commit %0d tail %0d dwait %0d", u_lsu.u_sq.head_q,
               u_lsu.u_sq.drain_q, u_lsu.u_sq.commit_q, u_lsu.u_sq.tail_q, u_lsu.u_sq.dwait_q);
      $display("LQ head %0d tail %0d", u_lsu.u_lq.head_q, u_lsu.u_lq.tail_q);
      for (int m = 0; m < DCACHE_MSHRS; m++) begin
        $display("MSHR %0d valid %0d phase %0d arrived %b written %b vneed %0d inflight %0d", m,
                 u_dcache.u_mshr.valid_q[m], u_dcache.u_mshr.phase_q[m],
                 u_dcache.u_mshr.arrived_q[m], u_dcache.u_mshr.written_q[m],
                 u_dcache.u_mshr.vneed_q[m], u_dcache.u_mshr.inflight_q[m]);
      end
      $display("atomic state %0d dev state %0d", u_lsu.u_amo.state_q, u_lsu.u_dev.state_q);
    end
  endtask

  // The memory model's error lines fail at every read, so every store that needs one faults at
  // its probe: no committed store can be dropped at its drain here.
  always_ff @(posedge clk) begin
    if (rst_n && lsu_csr_buserr_valid) begin
      $error("store dropped at its drain (addr %h)", lsu_csr_buserr_addr);
    end
  end

  logic unused;
  assign unused = ^{dc_pmu_busy};

endmodule
