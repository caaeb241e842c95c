// wk_mmu_walk_bind: binds the walker handshake checkers, wk_mmu_walk_sva into every walker and
// wk_mmu_port_sva into wk_mmu, on their ports. The bind statements stand at file level.

bind wk_mmu_ptw wk_mmu_walk_sva u_wk_mmu_walk_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_valid_i),
    .req_dest_i (req_dest_i),
    .req_level_i(req_level_i),
    .req_ready_o(req_ready_o),
    .merge_i    (merge_i),
    .mergeable_o(mergeable_o),
    .rd_valid_o (rd_valid_o),
    .rd_paddr_o (rd_paddr_o),
    .rsp_valid_i(rsp_valid_i),
    .rsp_i      (rsp_i),
    .wc_fill_o  (wc_fill_o),
    .ans_valid_o(ans_valid_o),
    .ans_o      (ans_o),
    .busy_o     (busy_o)
);

bind wk_mmu wk_mmu_port_sva #(
    .N_WALK(N_WALK)
) u_wk_mmu_port_sva (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .mmu_biu_walk_valid_o(mmu_biu_walk_valid_o),
    .biu_mmu_walk_ready_i(biu_mmu_walk_ready_i),
    .mmu_biu_walk_paddr_o(mmu_biu_walk_paddr_o),
    .biu_mmu_walk_valid_i(biu_mmu_walk_valid_i),
    .mmu_pmu_busy_o      (mmu_pmu_busy_o)
);
