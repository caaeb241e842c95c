// Checkers of the fetch unit and decode, and the file that binds them (compile with the RTL).
dv/assertions/ifu/wk_ifu_sva.sv
dv/assertions/ifu/wk_ifu_internal_sva.sv
dv/assertions/ifu/wk_decode_sva.sv
dv/assertions/ifu/wk_ifu_bind.sv
