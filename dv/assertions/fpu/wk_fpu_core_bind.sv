// Binds the FPU checker into wk_core, sampled on the free-running core clock: the FPU runs on
// a gated clock, and the checker's properties count core cycles (the issue unit's slot rules),
// which a gated sampling clock would skip. The FPU unit testbench binds it into wk_fpu
// instead (wk_fpu_bind.sv), where the clock is never gated.
bind wk_core wk_fpu_sva u_wk_fpu_sva (
    .clk_i                (clk_core_i),
    .rst_ni               (rst_n),
    .isu_fpu_req_i        (u_fpu.isu_fpu_req_i),
    .isu_fpu_rr_valid_i   (u_fpu.isu_fpu_rr_valid_i),
    .fpu_isu_fmisc_block_o(u_fpu.fpu_isu_fmisc_block_o),
    .fpu_isu_fdiv_wait_o  (u_fpu.fpu_isu_fdiv_wait_o),
    .fpu_isu_fdiv_busy_o  (u_fpu.fpu_isu_fdiv_busy_o),
    .exu_br_update_i      (u_fpu.exu_br_update_i),
    .rob_flush_i          (u_fpu.rob_flush_i),
    .csr_fpu_fs_on_i      (u_fpu.csr_fpu_fs_on_i),
    .fpu_isu_wakeup_o     (u_fpu.fpu_isu_wakeup_o),
    .fpu_isu_wb_o         (u_fpu.fpu_isu_wb_o),
    .fpu_rob_complete_o   (u_fpu.fpu_rob_complete_o),
    .fpu_pmu_busy_o       (u_fpu.fpu_pmu_busy_o),
    .fma_out_valid        (u_fpu.fma_out.valid),
    .misc_out_valid       (u_fpu.misc_out.valid),
    .div_out_valid        (u_fpu.div_out.valid),
    .fma_wake             (u_fpu.fma_f5_valid),
    .div_gnt              (u_fpu.div_gnt),
    .div_wait             (u_fpu.div_wait),
    .fma_busy             (u_fpu.fma_busy),
    .misc_busy            (u_fpu.misc_busy),
    .res_valid_q          (u_fpu.res_valid_q)
);
