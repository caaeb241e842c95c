// wk_ftq_bind: binds wk_ftq_sva into every instance of wk_ftq. The bind statement stands at
// file level, so compiling this file with the design is enough.

bind wk_ftq wk_ftq_sva #(
    .FTQ_ENTRIES(FTQ_ENTRIES)
) u_wk_ftq_sva (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .head_q               (head_q),
    .cmt_q                (cmt_q),
    .fch_q                (fch_q),
    .pf_q                 (pf_q),
    .tail_q               (tail_q),
    .cmt_c                (cmt_c),
    .flush_v              (flush_v),
    .misp_v               (misp_v),
    .rst_v                (rst_v),
    .red_v                (red_v),
    .ovr_v                (ovr_v),
    .ovr_sq               (ovr_sq),
    .enq_we               (enq_we),
    .corr_v               (corr_v),
    .corr_idx             (corr_idx),
    .bpu_ftq_enq_valid_i  (bpu_ftq_enq_valid_i),
    .ftq_bpu_enq_ready_o  (ftq_bpu_enq_ready_o),
    .bpu_ftq_ovr_i        (bpu_ftq_ovr_i),
    .ftq_bpu_train_valid_o(ftq_bpu_train_valid_o),
    .ftq_bpu_train_o      (ftq_bpu_train_o),
    .bpu_ftq_train_ready_i(bpu_ftq_train_ready_i),
    .ftq_ifu_fetch_valid_o(ftq_ifu_fetch_valid_o),
    .ftq_ifu_fetch_o      (ftq_ifu_fetch_o),
    .ifu_ftq_fetch_ready_i(ifu_ftq_fetch_ready_i),
    .ftq_ifu_squash_o     (ftq_ifu_squash_o),
    .ftq_ifu_squash_idx_o (ftq_ifu_squash_idx_o),
    .ftq_ifu_pf_valid_o   (ftq_ifu_pf_valid_o),
    .ftq_ifu_pf_o         (ftq_ifu_pf_o),
    .ifu_ftq_pf_ready_i   (ifu_ftq_pf_ready_i),
    .ifu_ftq_resteer_i    (ifu_ftq_resteer_i),
    .exu_br_update_i      (exu_br_update_i),
    .rob_ftq_commit_i     (rob_ftq_commit_i)
);
