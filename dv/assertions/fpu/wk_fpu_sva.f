// Checker of the FPU and the file that binds it (compile with the RTL).
dv/assertions/fpu/wk_fpu_sva.sv
dv/assertions/fpu/wk_fpu_bind.sv
