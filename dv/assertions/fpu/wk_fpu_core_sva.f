// Checker of the FPU bound into wk_core on the free-running core clock (the core's list);
// wk_fpu_sva.f binds the same checker into wk_fpu for the FPU unit testbench.
dv/assertions/fpu/wk_fpu_sva.sv
dv/assertions/fpu/wk_fpu_core_bind.sv
