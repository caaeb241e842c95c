# Unit test of the FPU against Berkeley SoftFloat from the Spike package, through DPI-C (see
# doc/testplan.rst, FPU unit test), in both configurations (their branch-mask, register and
# ROB widths differ). It prints the FMA latency and throughput as FIGURE lines and fails when
# the throughput is below one op per cycle.
UNIT_TESTS += fpu fpu_sensor

# SoftFloat headers and library of the Spike package in the build folder's venv (the package
# builds SoftFloat into libriscv.so; only its C functions are called).
FPU_SF_CFLAGS = -I$(abspath $(BUILD_DIR)/spike/include/softfloat)
FPU_SF_LDFLAGS = -L$(abspath $(BUILD_DIR)/spike/lib) -lriscv -Xlinker -rpath \
                 -Xlinker $(abspath $(BUILD_DIR)/spike/lib)

# $(call fpu_sources,cfg)
fpu_sources = rtl/pkg/wk_cfg_pkg_$(1).sv rtl/pkg/wk_pkg.sv rtl/isu/wk_isu_pkg.sv \
              rtl/fpu/wk_fpu_pkg.sv rtl/fpu/wk_fpu_fma.sv rtl/fpu/wk_fpu_misc.sv \
              rtl/fpu/wk_fpu_div.sv rtl/fpu/wk_fpu.sv -f dv/assertions/fpu/wk_fpu_sva.f \
              dv/unit/fpu/tb_fpu.sv dv/unit/fpu/wk_fpu_ref.cc \
              -CFLAGS '$(FPU_SF_CFLAGS)' -LDFLAGS '$(FPU_SF_LDFLAGS)'

test-fpu: $(WK_SPIKE_STAMP)
	@$(call verilator_test,fpu,tb_fpu,$(call fpu_sources,edge),+verilator+seed+51)

test-fpu_sensor: $(WK_SPIKE_STAMP)
	@$(call verilator_test,fpu_sensor,tb_fpu,$(call fpu_sources,sensor),+verilator+seed+52)
