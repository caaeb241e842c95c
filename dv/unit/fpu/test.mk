# Unit test of the FPU against Berkeley SoftFloat from the Spike package, through DPI-C (see
# doc/testplan.rst, FPU unit test), in both configurations (their branch-mask, register and
# ROB widths differ). It prints the FMA latency and throughput as FIGURE lines and fails when
# the throughput is below one op per cycle, and fails when SoftFloat is missing.
UNIT_TESTS += fpu fpu_sensor

# SoftFloat headers and library of the Spike package in the build folder's venv (the package
# builds SoftFloat into libriscv.so; only its C functions are called, so the library's C++ ABI
# does not matter here).
FPU_SF_DIR = $(abspath $(BUILD_DIR)/spike)
FPU_SF_CHECK = test -f $(FPU_SF_DIR)/include/softfloat/softfloat.h \
               && test -f $(FPU_SF_DIR)/lib/libriscv.so \
               || { echo 'SoftFloat of the Spike package not found under $(FPU_SF_DIR)'; exit 1; }
FPU_SF_LDFLAGS = -L$(FPU_SF_DIR)/lib -lriscv -Xlinker -rpath -Xlinker $(FPU_SF_DIR)/lib

# $(call fpu_sources,cfg)
fpu_sources = rtl/pkg/wk_cfg_pkg_$(1).sv rtl/pkg/wk_pkg.sv rtl/isu/wk_isu_pkg.sv \
              rtl/fpu/wk_fpu_pkg.sv rtl/fpu/wk_fpu_fma.sv rtl/fpu/wk_fpu_misc.sv \
              rtl/fpu/wk_fpu_div.sv rtl/fpu/wk_fpu.sv -f dv/assertions/fpu/wk_fpu_sva.f \
              dv/unit/fpu/tb_fpu.sv dv/unit/fpu/wk_fpu_ref.cc \
              -CFLAGS '-I$(FPU_SF_DIR)/include/softfloat' -LDFLAGS '$(FPU_SF_LDFLAGS)'

# $(call fpu_run,test name,cfg,seed)
fpu_run = $(call run_check,$(1),$(FPU_SF_CHECK); $(call verilator_cov_clean,$(1)) \
          && $(VERILATOR) $(VERILATOR_TB_FLAGS) $(VERILATOR_COV_FLAGS) \
          --Mdir $(BUILD_DIR)/$(1)/obj --top-module tb_fpu $(call fpu_sources,$(2)) \
          && $(BUILD_DIR)/$(1)/obj/Vtb_fpu +verilator+rand+reset+2 +verilator+seed+$(3) \
          $(call verilator_cov_file,$(1)))

test-fpu: $(WK_SPIKE_STAMP)
	@$(call fpu_run,fpu,edge,51)

test-fpu_sensor: $(WK_SPIKE_STAMP)
	@$(call fpu_run,fpu_sensor,sensor,52)
