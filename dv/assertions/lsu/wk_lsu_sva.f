// Checkers of the load-store unit and the file that binds them (compile with the RTL).
dv/assertions/lsu/wk_lsu_sva.sv
dv/assertions/lsu/wk_lsu_lq_sva.sv
dv/assertions/lsu/wk_lsu_sq_sva.sv
dv/assertions/lsu/wk_lsu_viol_sva.sv
dv/assertions/lsu/wk_lsu_bind.sv
