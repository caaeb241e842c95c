// Wicklow-CPU file list, sensor-gateway configuration: its wk_cfg_pkg, then the shared list.
// Paths are relative to the repository root. Top module: wk_core.
rtl/pkg/wk_cfg_pkg_sensor.sv
-f rtl/wk_common.f
