// Checker of wk_core's reset domains on the core clock and the file that binds it (compile with
// the RTL).
dv/assertions/top/wk_core_rst_edge_sva.sv
dv/assertions/top/wk_core_rst_sva.sv
dv/assertions/top/wk_core_rst_bind.sv
