// Checkers of the execution unit and the file that binds them (compile with the RTL).
dv/assertions/exu/wk_exu_sva.sv
dv/assertions/exu/wk_div_sva.sv
dv/assertions/exu/wk_exu_bind.sv
