// wk_core_pmu_bind: binds the clock-gating checker into wk_core (the core only); it reaches the
// power controller's enables and the prefetcher's stages by hierarchical names.

bind wk_core wk_core_pmu_sva u_wk_core_pmu_sva (
    .clk_i(clk_core_i),
    .rst_ni(rst_n),
    .gated_q(!u_pmu.main_en),
    .lsq_en(u_pmu.lsq_en),
    .lsq_write(dis_lsu_valid != '0),
    .fpu_busy(fpu_pmu_busy),
    .pf_en(u_pmu.pf_en),
    .pf_trig(bpu_pf_trig.valid && u_btbpf.csr_pf_enable_i),
    .pf_trig_data(bpu_pf_trig),
    .pf_work     (u_btbpf.fill_chain_valid || u_btbpf.trig_busy || (u_btbpf.pfq_count != '0) ||
                  u_btbpf.engine_busy || u_btbpf.fence),
    .mmu_busy(mmu_pmu_busy),
    .lsq_busy(lsu_pmu_lq_sq_busy),
    .bus_req     (ic_biu_rd_valid || dc_biu_rd_valid || dc_biu_wr_valid || dc_biu_dev_valid ||
                  (mmu_biu_walk_valid != '0))
);
