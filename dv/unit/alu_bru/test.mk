# Unit test of the ALU and the branch unit against a C reference through DPI-C (see
# doc/exu.rst, verification), in both configurations.
UNIT_TESTS += alu_bru

# $(call alu_bru_run,cfg,seed)
alu_bru_run = $(VERILATOR) $(VERILATOR_TB_FLAGS) $(VERILATOR_COV_FLAGS) \
              --Mdir $(BUILD_DIR)/alu_bru/obj_$(1) \
              --top-module tb_alu_bru rtl/pkg/wk_cfg_pkg_$(1).sv rtl/pkg/wk_pkg.sv \
              rtl/exu/wk_alu.sv rtl/exu/wk_bru.sv dv/unit/alu_bru/tb_alu_bru.sv \
              dv/unit/alu_bru/wk_alu_bru_ref.cc \
              && $(BUILD_DIR)/alu_bru/obj_$(1)/Vtb_alu_bru +verilator+rand+reset+2 \
              +verilator+seed+$(2) $(call verilator_cov_file,alu_bru,$(1))

test-alu_bru:
	@$(call run_check,alu_bru,$(call verilator_cov_clean,alu_bru) && $(call alu_bru_run,edge,41) \
	  && $(call alu_bru_run,sensor,42))
