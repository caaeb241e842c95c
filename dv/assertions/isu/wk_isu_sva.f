// Checkers of the issue unit and the file that binds them (compile with the RTL).
dv/assertions/isu/wk_issue_queue_sva.sv
dv/assertions/isu/wk_isu_sva.sv
dv/assertions/isu/wk_isu_bind.sv
