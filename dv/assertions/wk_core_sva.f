// Every checker of wk_core's units and their bind files, for a testbench of the whole core
// (compile after the RTL file list of the configuration).
-f dv/assertions/common/wk_common_sva.f
-f dv/assertions/bpu/wk_bpu_sva.f
-f dv/assertions/btbpf/wk_btbpf_sva.f
-f dv/assertions/ftq/wk_ftq_sva.f
-f dv/assertions/ifu/wk_ifu_sva.f
-f dv/assertions/dec/wk_dec_sva.f
-f dv/assertions/isu/wk_isu_sva.f
-f dv/assertions/exu/wk_exu_sva.f
-f dv/assertions/fpu/wk_fpu_core_sva.f
-f dv/assertions/lsu/wk_lsu_sva.f
-f dv/assertions/dcache/wk_dcache_sva.f
-f dv/assertions/biu/wk_biu_sva.f
-f dv/assertions/rob/wk_rob_sva.f
-f dv/assertions/mmu/wk_mmu_sva.f
-f dv/assertions/pmu/wk_pmu_sva.f
-f dv/assertions/dbg/wk_dbg_trig_sva.f
-f dv/assertions/dbg/wk_dbg_sva.f
-f dv/assertions/top/wk_core_rst_sva.f
