// Lint waivers for Verilator (make lint runs verilator --lint-only -Wall with this file).
// Each waiver names its rule and files and gives the reason; keep them few and narrow.
`verilator_config

// One package, wk_cfg_pkg, has one file per configuration (wk_cfg_pkg_edge.sv,
// wk_cfg_pkg_sensor.sv); a configuration's file list compiles exactly one of them.
lint_off -rule DECLFILENAME -file "rtl/pkg/wk_cfg_pkg_*.sv"

// The shared-definition packages hold constants for every unit and both configurations; a
// given configuration or an unfinished design does not use all of them.
lint_off -rule UNUSEDPARAM -file "rtl/pkg/*.sv"

// The top level connects every unit by its final ports. The trace port has no RTL: the
// busy and idle outputs that the power controller does not read have no reader.
lint_off -rule UNUSEDSIGNAL -file "rtl/top/wk_core.sv" -match "*_pmu_*"
lint_off -rule PINCONNECTEMPTY -file "rtl/top/wk_core.sv"


