// Wicklow-CPU file list, edge-application configuration: its wk_cfg_pkg, then the shared list.
// Paths are relative to the repository root. Top module: wk_core.
rtl/pkg/wk_cfg_pkg_edge.sv
-f rtl/wk_common.f
