// Binds the retire monitor into the commit unit; it reads the retire trace port trace_o,
// RETIRE_W records wide.
bind wk_rob wk_retire_monitor #(
    .CommitW(RETIRE_W)
) u_retire_monitor (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .trace_i(trace_o)
);
