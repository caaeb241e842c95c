// Binds the wake-latency monitor into the core: the interrupt ports, the power controller's
// light-idle state, the fetch unit's I-cache read and its window address, the retire trace
// that wk_retire_shadow rebuilds (wk_retire_shadow_bind.sv) on the commit unit's clock, and
// for the printed steps the wake, the flush, the redirect, the enqueue and the fetch request.
bind wk_core wk_wake_monitor #(
    .CommitW(wk_cfg_pkg::COMMIT_W)
) u_wake_monitor (
    .clk_i        (clk_core_i),
    .rst_ni       (rst_n),
    .irq_i        ({irq_m_ext_i, irq_s_ext_i, irq_m_timer_i, irq_m_soft_i}),
    .idle_i       (u_pmu.u_seq.state_q == u_pmu.u_seq.S_IDLE),
    .fetch_i      (u_ifu.u_icache.rd_valid_i),
    .fetch_vaddr_i(u_ifu.u_icache.rd_vaddr_i),
    .trace_clk_i  (u_rob.clk_i),
    .trace_i      (u_retire_shadow.trace_o),
    .wake_i       (csr_pmu_wake),
    .flush_i      (rob_flush.valid),
    .redirect_i   (ftq_bpu_redirect.valid),
    .enq_i        (bpu_ftq_enq_valid),
    .fetch_req_i  (ftq_ifu_fetch_valid)
);
