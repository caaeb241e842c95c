// wk_core_pmu_bind: binds the clock-gating checker into wk_core (the core only); it reaches the
// power controller's enables by hierarchical names.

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
