# Bring-up test of the load-store unit with its L1 data cache (see doc/lsu.rst, unit test), in
# both configurations, each on its own fixed seed. The common cells are found by module name,
# so the test builds the same before and after the units join the shared file list.
LSU_SMOKE_SOURCES := rtl/pkg/wk_pkg.sv $(COMMON_TB_SOURCES) -f rtl/dcache/wk_dcache.f \
                     rtl/mmu/wk_mmu_pkg.sv -f rtl/lsu/wk_lsu.f \
                     -f dv/assertions/dcache/wk_dcache_sva.f \
                     -f dv/assertions/lsu/wk_lsu_sva.f dv/unit/lsu_smoke/lsu_smoke_pkg.sv \
                     dv/unit/lsu_smoke/lsu_smoke_mem.sv dv/unit/lsu_smoke/lsu_smoke_core.sv \
                     dv/unit/lsu_smoke/tb_lsu_smoke.sv

UNIT_TESTS += lsu_smoke_edge lsu_smoke_sensor

test-lsu_smoke_edge:
	@$(call verilator_test,lsu_smoke_edge,tb_lsu_smoke,rtl/pkg/wk_cfg_pkg_edge.sv \
	  $(LSU_SMOKE_SOURCES),+verilator+seed+1)

test-lsu_smoke_sensor:
	@$(call verilator_test,lsu_smoke_sensor,tb_lsu_smoke,rtl/pkg/wk_cfg_pkg_sensor.sv \
	  $(LSU_SMOKE_SOURCES),+verilator+seed+2)
