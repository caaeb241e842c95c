// wk_mmu_bind: binds the MMU checkers into every instance of their modules. The bind
// statements stand at file level, so compiling this file with the design is enough.

bind wk_tlb wk_tlb_sva #(
    .ENTRIES(ENTRIES),
    .PORTS  (PORTS),
    .REQ_BIT(REQ_BIT)
) u_wk_tlb_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_i       (req_i),
    .hit         (hit),
    .victim      (victim),
    .walk_valid_o(walk_valid_o),
    .walk_req_o  (walk_req_o),
    .walk_ready_i(walk_ready_i),
    .ans_valid_i (ans_valid_i),
    .ans_i       (ans_i),
    .gen_adv_i   (gen_adv_i),
    .ms_q        (ms_q),
    .busy_o      (busy_o)
);

bind wk_mmu_ptw wk_mmu_ptw_sva u_wk_mmu_ptw_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .rd_valid_o (rd_valid_o),
    .rd_paddr_o (rd_paddr_o),
    .rd_ready_i (rd_ready_i),
    .rsp_valid_i(rsp_valid_i),
    .ans_valid_o(ans_valid_o),
    .ans_o      (ans_o),
    .wc_fill_o  (wc_fill_o),
    .stale      (stale),
    .busy_o     (busy_o),
    .dc_valid_o (dc_valid_o),
    .dc_req_o   (dc_req_o),
    .dc_ready_i (dc_ready_i),
    .dc_rsp_i   (dc_rsp_i),
    .adue_i     (adue_i)
);

bind wk_mmu wk_mmu_sva #(
    .N_WALK(N_WALK)
) u_wk_mmu_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tlb_req_valid (tlb_req_valid),
    .arb_gnt       (arb_gnt),
    .s1_valid_q    (s1_valid_q),
    .s1_miss       (s1_miss),
    .s1_move       (s1_move),
    .l2_hit_ans    (l2_hit_ans),
    .s1_dest_q     (s1_dest_q),
    .alloc         (alloc),
    .gnt_merge     (gnt_merge),
    .ptw_ready     (ptw_ready),
    .ptw_ans_valid (ptw_ans_valid),
    .ptw_ans       (ptw_ans),
    .tlb_ans_valid (tlb_ans_valid),
    .ptw_busy      (ptw_busy),
    .tlb_busy      (tlb_busy),
    .gen_adv       (gen_adv),
    .mmu_pmu_busy_o(mmu_pmu_busy_o)
);
