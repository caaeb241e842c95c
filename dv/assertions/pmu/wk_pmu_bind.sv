// wk_pmu_bind: binds the power controller's checker into wk_pmu and the clock-gating checker
// into wk_core; both reach internal state by hierarchical names.

bind wk_pmu wk_pmu_sva u_wk_pmu_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .idle_q     (u_seq.state_q == u_seq.S_IDLE),
    .stopped_q  (u_seq.state_q == u_seq.S_STOPPED),
    .main_en    (main_en),
    .fpu_en     (fpu_en),
    .pf_en      (pf_en),
    .walk_en    (walk_en),
    .lsq_en     (lsq_en),
    .wake       (csr_pmu_wake_i),
    .qreq_n_sync(qreq_n_sync),
    .qaccept_no (qaccept_no),
    .qdeny_o    (qdeny_o),
    .qactive_o  (qactive_o),
    .irq_lines  (irq_lines_i),
    .irq_en     (csr_pmu_irq_en_i),
    .drained    (u_seq.drained),
    .mem_quiet  (mem_quiet),
    .biu_idle   (biu_pmu_idle_i),
    .dclean_req (pmu_lsu_dclean_req_o),
    .dclean_done(lsu_pmu_dclean_done_i)
);

bind wk_core wk_core_pmu_sva u_wk_core_pmu_sva (
    .clk_i    (clk_core_i),
    .rst_ni   (rst_n),
    .gated_q  (!u_pmu.main_en),
    .lsq_en   (u_pmu.lsq_en),
    .lsq_write(dis_lsu_valid != '0),
    .fpu_busy (fpu_pmu_busy),
    .pf_busy  (pf_pmu_busy),
    .mmu_busy (mmu_pmu_busy),
    .lsq_busy (lsu_pmu_lq_sq_busy)
);
