// Checkers of the prediction unit and the file that binds them (compile with the RTL, after the
// common-cell checkers).
dv/assertions/bpu/wk_bpu_sva.sv
dv/assertions/bpu/wk_bpu_l2btb_sva.sv
dv/assertions/bpu/wk_bpu_bind.sv
