// wk_ifu_bind: binds the fetch unit and decode checkers into every instance. The bind
// statements stand at file level, so compiling this file with the design is enough.

bind wk_ifu wk_ifu_sva #(
    .DECODE_W(DECODE_W)
) u_wk_ifu_sva (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .ftq_ifu_req_valid_i   (ftq_ifu_req_valid_i),
    .ftq_ifu_req_i         (ftq_ifu_req_i),
    .ifu_ftq_req_ready_o   (ifu_ftq_req_ready_o),
    .ftq_ifu_pf_valid_i    (ftq_ifu_pf_valid_i),
    .ftq_ifu_pf_i          (ftq_ifu_pf_i),
    .ifu_ftq_pf_ready_o    (ifu_ftq_pf_ready_o),
    .ftq_ifu_squash_valid_i(ftq_ifu_squash_valid_i),
    .ifu_ftq_resteer_o     (ifu_ftq_resteer_o),
    .rob_flush_i           (rob_flush_i),
    .exu_br_update_i       (exu_br_update_i),
    .ifu_dec_valid_o       (ifu_dec_valid_o),
    .ifu_dec_insn_o        (ifu_dec_insn_o),
    .dec_ifu_ready_i       (dec_ifu_ready_i),
    .ic_biu_rd_valid_o     (ic_biu_rd_valid_o),
    .biu_ic_rd_ready_i     (biu_ic_rd_ready_i),
    .ic_biu_rd_req_o       (ic_biu_rd_req_o)
);

bind wk_ifu wk_ifu_internal_sva #(
    .IBUF_ENTRIES(IBUF_ENTRIES),
    .ICACHE_MSHRS(ICACHE_MSHRS)
) u_wk_ifu_internal_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .fbq_count       (u_seq.count),
    .f1_read         (u_seq.rd_valid_o),
    .f2_valid        (u_seq.f2_valid_q),
    .f3_free         (u_seq.f3_free_i),
    .ibuf_count      (u_ibuf.count_q),
    .ibuf_write      (u_ibuf.wr_valid_i),
    .ibuf_write_count(u_ibuf.wr_count_i),
    .ibuf_free       (u_ibuf.free_o),
    .beat_valid      (biu_ic_rd_valid_i),
    .beat_mshr       (biu_ic_rd_beat_i.mshr),
    .mshr_state      (u_icache.u_mshr.state_q),
    .alloc           (u_icache.alloc_valid),
    .mshr_free       (u_icache.mshr_free),
    .squash          (u_seq.squash_valid_i),
    .f1_valid        (u_seq.f1_valid_q),
    .f1_drop         (u_seq.f1_drop),
    .f1_adv          (u_seq.f1_adv),
    .f2_drop         (u_seq.f2_drop),
    .f3_valid        (u_align.f3_valid_q),
    .f3_drop         (u_align.f3_drop),
    .pend_valid      (u_align.pend_valid_q),
    .f3_first        (u_align.f3_q.acc.kind == wk_ifu_pkg::ACC_FIRST),
    .f3_skip         (u_align.skip),
    .f3_ftq          (u_align.f3_q.acc.ftq_idx),
    .pend_ftq        (u_align.pend_ftq_q),
    .mshr_line       (u_icache.u_mshr.paddr_line),
    .mshr_drop       (u_icache.u_mshr.drop_q)
);

bind wk_decode wk_decode_sva #(
    .DECODE_W(DECODE_W)
) u_wk_decode_sva (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .ifu_dec_valid_i       (ifu_dec_valid_i),
    .dec_ifu_ready_o       (dec_ifu_ready_o),
    .ftq_ifu_squash_valid_i(ftq_ifu_squash_valid_i),
    .rob_flush_i           (rob_flush_i),
    .exu_br_update_i       (exu_br_update_i),
    .dec_ren_valid_o       (dec_ren_valid_o),
    .dec_ren_uop_o         (dec_ren_uop_o),
    .ren_dec_ready_i       (ren_dec_ready_i)
);
