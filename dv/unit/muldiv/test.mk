# Unit test of the multiplier and divider against a C reference through DPI-C (see doc/exu.rst,
# verification), in both configurations (their branch-mask, register and ROB widths differ).
UNIT_TESTS += muldiv

# $(call muldiv_sources,cfg)
muldiv_sources = rtl/pkg/wk_cfg_pkg_$(1).sv rtl/pkg/wk_pkg.sv rtl/isu/wk_isu_pkg.sv \
                 rtl/exu/wk_exu_pkg.sv rtl/exu/wk_mul.sv rtl/exu/wk_div.sv \
                 -f dv/assertions/exu/wk_exu_sva.f dv/unit/muldiv/tb_muldiv.sv \
                 dv/unit/muldiv/wk_muldiv_ref.cc

# $(call muldiv_run,cfg,seed)
muldiv_run = $(VERILATOR) $(VERILATOR_TB_FLAGS) $(VERILATOR_COV_FLAGS) \
             --Mdir $(BUILD_DIR)/muldiv/obj_$(1) \
             --top-module tb_muldiv $(call muldiv_sources,$(1)) \
             && $(BUILD_DIR)/muldiv/obj_$(1)/Vtb_muldiv +verilator+rand+reset+2 \
             +verilator+seed+$(2) $(call verilator_cov_file,muldiv,$(1))

test-muldiv:
	@$(call run_check,muldiv,$(call verilator_cov_clean,muldiv) && $(call muldiv_run,edge,31) \
	  && $(call muldiv_run,sensor,32))
