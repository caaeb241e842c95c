// Binds the retire monitor into the commit unit; it reads the commit unit's retire trace
// rob_trace, RETIRE_W records wide (a signal of wk_rob, not a port).
bind wk_rob wk_retire_monitor #(
    .CommitW(RETIRE_W)
) u_retire_monitor (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .trace_i(rob_trace)
);
