// wk_dec_bind: binds each decode-and-rename checker into every instance of its module. The bind
// statements stand at file level, so compiling this file with the design is enough.

bind wk_rename wk_rename_sva #(
    .DECODE_W      (DECODE_W),
    .COMMIT_W      (COMMIT_W),
    .INT_PREGS     (INT_PREGS),
    .FP_PREGS      (FP_PREGS),
    .BR_CHECKPOINTS(BR_CHECKPOINTS)
) u_wk_rename_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .dec_ren_valid_i (dec_ren_valid_i),
    .dec_ren_uop_i   (dec_ren_uop_i),
    .ren_dec_ready_o (ren_dec_ready_o),
    .ren_dis_valid_o (ren_dis_valid_o),
    .ren_dis_uop_o   (ren_dis_uop_o),
    .dis_ren_ready_i (dis_ren_ready_i),
    .exu_br_update_i (exu_br_update_i),
    .rob_flush_i     (rob_flush_i),
    .rob_ren_commit_i(rob_ren_commit_i),
    .fire_r1         (fire_r1),
    .uop_r1          (uop_r1),
    .ckpt_held       (ckpt_held),
    .int_free_count  (int_free_count),
    .fp_free_count   (fp_free_count)
);

bind wk_freelist wk_freelist_sva #(
    .NUM_PREGS(NUM_PREGS),
    .ALLOC_W  (ALLOC_W),
    .FREE_W   (FREE_W),
    .CKPTS    (CKPTS)
) u_wk_freelist_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_req_i  (alloc_req_i),
    .alloc_fire_i (alloc_fire_i),
    .alloc_preg_o (alloc_preg_o),
    .alloc_ok_o   (alloc_ok_o),
    .free_count_o (free_count_o),
    .restore_i    (restore_i),
    .restore_tag_i(restore_tag_i),
    .flush_i      (flush_i),
    .commit_we_i  (commit_we_i),
    .head_q       (head_q),
    .cmt_head_q   (cmt_head_q),
    .restore_head (restore_head)
);

bind wk_dispatch wk_dispatch_sva #(
    .DECODE_W      (DECODE_W),
    .ROB_ENTRIES   (ROB_ENTRIES),
    .IQ_INT_ENTRIES(IQ_INT_ENTRIES),
    .IQ_MEM_ENTRIES(IQ_MEM_ENTRIES),
    .IQ_FP_ENTRIES (IQ_FP_ENTRIES),
    .LQ_ENTRIES    (LQ_ENTRIES),
    .SQ_ENTRIES    (SQ_ENTRIES)
) u_wk_dispatch_sva (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ren_dis_valid_i   (ren_dis_valid_i),
    .ren_dis_uop_i     (ren_dis_uop_i),
    .dis_ren_ready_o   (dis_ren_ready_o),
    .rob_dis_tail_i    (rob_dis_tail_i),
    .rob_dis_free_i    (rob_dis_free_i),
    .rob_dis_empty_i   (rob_dis_empty_i),
    .dis_rob_valid_o   (dis_rob_valid_o),
    .dis_rob_uop_o     (dis_rob_uop_o),
    .isu_dis_free_int_i(isu_dis_free_int_i),
    .isu_dis_free_mem_i(isu_dis_free_mem_i),
    .isu_dis_free_fp_i (isu_dis_free_fp_i),
    .dis_isu_valid_o   (dis_isu_valid_o),
    .lsu_dis_lq_free_i (lsu_dis_lq_free_i),
    .lsu_dis_sq_free_i (lsu_dis_sq_free_i),
    .dis_lsu_valid_o   (dis_lsu_valid_o),
    .exu_br_update_i   (exu_br_update_i),
    .rob_flush_i       (rob_flush_i)
);
