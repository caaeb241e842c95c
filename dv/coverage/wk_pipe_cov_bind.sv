// Binds the pipeline covergroups (wk_pipe_cov) into every wk_core; the sizes come from the
// configuration package of the build.
bind wk_core wk_pipe_cov #(
    .RobEntries  (wk_cfg_pkg::ROB_ENTRIES),
    .IqIntEntries(wk_cfg_pkg::IQ_INT_ENTRIES),
    .IqMemEntries(wk_cfg_pkg::IQ_MEM_ENTRIES),
    .LqEntries   (wk_cfg_pkg::LQ_ENTRIES),
    .SqEntries   (wk_cfg_pkg::SQ_ENTRIES),
    .RobCntW     (ROB_CNT_W),
    .IqIntCntW   (IQ_INT_CNT_W),
    .IqMemCntW   (IQ_MEM_CNT_W),
    .LqCntW      (LQ_CNT_W),
    .SqCntW      (SQ_CNT_W)
) u_pipe_cov (
    .clk_i              (clk_core_i),
    .rst_ni             (rst_n),
    .isu_exu_req_i      (isu_exu_req),
    .isu_lsu_req_i      (isu_lsu_req),
    .exu_isu_div_busy_i (exu_isu_div_busy),
    .rob_flush_i        (rob_flush),
    .exu_br_update_i    (exu_br_update),
    .ifu_ftq_resteer_i  (ifu_ftq_resteer),
    .ftq_ifu_squash_i   (ftq_ifu_squash),
    .lsu_isu_load_spec_i(lsu_isu_load_spec),
    .rob_dis_free_i     (rob_dis_free),
    .isu_dis_free_int_i (isu_dis_free_int),
    .isu_dis_free_mem_i (isu_dis_free_mem),
    .lsu_dis_lq_free_i  (lsu_dis_lq_free),
    .lsu_dis_sq_free_i  (lsu_dis_sq_free)
);
