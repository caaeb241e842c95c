# bpu_smoke: directed bring-up test of the prediction unit and the FTQ (configuration CFG).
# Shows one prediction per cycle on an L1-BTB taken-hit loop, the L2-BTB hit latency and the
# override squash, the return stack, redirects and training; prints the figures in cycles.
UNIT_TESTS += bpu_smoke

BPU_SMOKE_SOURCES := rtl/pkg/wk_cfg_pkg_$(CFG).sv rtl/pkg/wk_pkg.sv $(COMMON_TB_SOURCES) \
                     rtl/bpu/wk_bpu_pkg.sv -y rtl/bpu -y rtl/ifu \
                     -f dv/assertions/bpu/wk_bpu_sva.f -f dv/assertions/ftq/wk_ftq_sva.f \
                     dv/unit/bpu_smoke/tb_bpu_smoke.sv

test-bpu_smoke:
	@$(call verilator_test,bpu_smoke,tb_bpu_smoke,$(BPU_SMOKE_SOURCES),)
