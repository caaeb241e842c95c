# Unit tests of the MMU's protection logic (see doc/testplan.rst, MMU unit tests). Configuration
# from CFG. mmu_pmp: the PMP decode and check port against a byte-wise model of the privileged
# specification's PMP rules.
UNIT_TESTS += mmu_pmp

MMU_PKG_SOURCES := rtl/pkg/wk_cfg_pkg_$(CFG).sv rtl/pkg/wk_pkg.sv rtl/mmu/wk_mmu_pkg.sv

test-mmu_pmp:
	@$(call verilator_test,mmu_pmp,tb_mmu_pmp,$(MMU_PKG_SOURCES) rtl/mmu/wk_pmp.sv \
	  rtl/mmu/wk_pmp_check.sv -Idv/unit/mmu dv/unit/mmu/tb_mmu_pmp.sv,+verilator+seed+31)
