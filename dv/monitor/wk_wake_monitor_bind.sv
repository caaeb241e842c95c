// Binds the wake-latency monitor into the core: the interrupt ports, the power controller's
// light-idle state and the fetch unit's I-cache read.
bind wk_core wk_wake_monitor u_wake_monitor (
    .clk_i  (clk_core_i),
    .rst_ni (rst_n),
    .irq_i  ({irq_m_ext_i, irq_s_ext_i, irq_m_timer_i, irq_m_soft_i}),
    .idle_i (u_pmu.u_seq.state_q == u_pmu.u_seq.S_IDLE),
    .fetch_i(u_ifu.u_icache.rd_valid_i)
);
