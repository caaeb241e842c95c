// Checkers of the power controller and the file that binds them (compile with the RTL).
dv/assertions/pmu/wk_pmu_sva.sv
dv/assertions/pmu/wk_core_pmu_sva.sv
dv/assertions/pmu/wk_pmu_bind.sv
dv/assertions/pmu/wk_core_pmu_bind.sv
