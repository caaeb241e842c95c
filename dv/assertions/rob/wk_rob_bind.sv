// wk_rob_bind: binds the commit unit's checkers. The ROB checkers are bound into wk_rob and
// reach the state of its entry and commit modules by hierarchical names; the CSR checker is
// bound into wk_csr. The bind statements stand at file level, so compiling this file with the
// design is enough.

bind wk_rob wk_rob_entries_sva #(
    .ENTRIES   (ENTRIES),
    .DISPATCH_W(DISPATCH_W),
    .RETIRE_W  (RETIRE_W)
) u_wk_rob_entries_sva (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .dis_rob_valid_i       (dis_rob_valid_i),
    .dis_rob_uop_i         (dis_rob_uop_i),
    .alloc_valid_o         (alloc_valid),
    .cpl_i                 (cpl),
    .cpl_take_o            (cpl_take),
    .br_ptr_i              (exu_br_update_i.rob_ptr),
    .br_kill_o             (br_kill),
    .flush_i               (flush_now),
    .ev_valid_i            (ev.valid),
    .ev_ptr_i              (ev.rob_ptr),
    .lsu_rob_replay_valid_i(lsu_rob_replay_valid_i),
    .lsu_rob_replay_ptr_i  (lsu_rob_replay_ptr_i),
    .commit_cnt_i          (commit_cnt),
    .head_q                (u_entries.head_q),
    .tail_q                (u_entries.tail_q),
    .count_q               (u_entries.count_q),
    .free_q                (u_entries.free_q),
    .empty_q               (u_entries.empty_q),
    .complete_q            (u_entries.complete_q)
);

bind wk_rob wk_rob_commit_sva #(
    .RETIRE_W(RETIRE_W)
) u_wk_rob_commit_sva (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .state_q                (u_commit.state_q),
    .hd_kind_q              (u_commit.hd_kind_q),
    .commit_vec             (u_commit.commit_vec),
    .irq_take               (u_commit.irq_take),
    .dbg_take               (u_commit.dbg_take),
    .slot_i                 (slot),
    .ev_valid_i             (ev.valid),
    .ev_ptr_i               (ev.rob_ptr),
    .csr_trap_valid_o       (rob_csr_trap.valid),
    .hd_tk_q                (u_commit.hd_tk_q),
    .csr_cmt_o              (rob_csr_cmt),
    .rob_ren_commit_o       (rob_ren_commit_o),
    .rob_ftq_commit_valid_o (rob_ftq_commit_o.valid),
    .rob_lsu_commit_loads_o (rob_lsu_commit_loads_o),
    .rob_lsu_commit_stores_o(rob_lsu_commit_stores_o),
    .rob_lsu_head_valid_o   (rob_lsu_head_valid_o),
    .rob_lsu_dclean_req_o   (rob_lsu_dclean_req_o),
    .lsu_rob_dclean_done_i  (lsu_rob_dclean_done_i),
    .rob_flush_valid_o      (rob_flush_o.valid),
    .rob_flush_kind_o       (rob_flush_o.kind)
);

bind wk_csr wk_csr_sva u_wk_csr_sva (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .priv_q            (priv_q),
    .mpp_q             (mst_q.mpp),
    .mepc_bit0_q       (mepc_q[0]),
    .sepc_bit0_q       (sepc_q[0]),
    .mtvec_bit1_q      (mtvec_q[1]),
    .stvec_bit1_q      (stvec_q[1]),
    .mie_q             (mie_q),
    .mideleg_q         (mideleg_q),
    .medeleg_q         (medeleg_q),
    .trap_valid_i      (rob_csr_trap_i.valid),
    .retired_i         (rob_csr_cmt_i.retired),
    .csr_commit_i      (rob_csr_cmt_i.csr_commit),
    .mret_i            (rob_csr_cmt_i.mret),
    .sret_i            (rob_csr_cmt_i.sret),
    .flush_i           (flush_i),
    .hw_valid_q        (hw_valid_q),
    .hw_capture        (hw_capture),
    .buserr_pending_q  (u_buserr.buserr_pending_q),
    .buserr_def_valid_q(u_buserr.def_valid_q),
    .buserr_defer      (u_buserr.defer),
    .buserr_status     (u_buserr.buserr_rd),
    .buserr_addr       (64'({u_buserr.buserr_rec_q.line, 6'b0})),
    .bus_error_irq_o   (bus_error_irq_o)
);

bind wk_rob wk_rob_dbg_sva #(
    .RETIRE_W(RETIRE_W)
) u_wk_rob_dbg_sva (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .debug_mode_q        (u_csr.debug_mode_q),
    .priv_q              (u_csr.priv_q),
    .dcsr_stoptime_q     (u_csr.u_debug.dcsr_q.stoptime),
    .stop_cnt            (u_csr.stop_cnt),
    .cnt_wr_en           (u_csr.wr_en),
    .mcycle_q            (u_csr.u_counters.mcycle_q),
    .minstret_q          (u_csr.u_counters.minstret_q),
    .csr_stoptime_o      (csr_stoptime_o),
    .state_q             (u_commit.state_q),
    .hd_tk_q             (u_commit.hd_tk_q),
    .irq_take            (u_commit.irq_take),
    .dbg_take            (u_commit.dbg_take),
    .dbg_hold            (u_commit.dbg_hold),
    .step_armed_q        (u_commit.step_armed_q),
    .commit_vec          (u_commit.commit_vec),
    .trap_valid          (rob_csr_trap.valid),
    .dbg_req             (rob_csr_dbg),
    .csr_cmt             (rob_csr_cmt),
    .rob_lsu_head_valid_o(rob_lsu_head_valid_o),
    .rob_flush_o         (rob_flush_o)
);
