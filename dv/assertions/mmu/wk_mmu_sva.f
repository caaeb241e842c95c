// Checkers of the MMU and the file that binds them (compile with the RTL).
dv/assertions/mmu/wk_tlb_sva.sv
dv/assertions/mmu/wk_mmu_ptw_sva.sv
dv/assertions/mmu/wk_mmu_sva.sv
dv/assertions/mmu/wk_mmu_walk_sva.sv
dv/assertions/mmu/wk_mmu_port_sva.sv
dv/assertions/mmu/wk_mmu_bind.sv
dv/assertions/mmu/wk_mmu_walk_bind.sv
