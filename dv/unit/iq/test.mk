# Unit test of wk_issue_queue against a reference scheduler model (see doc/testplan_iq.rst):
# the integer, memory and FP queues of each configuration, with the queue checkers bound in.
# It prints the throughput figures as FIGURE lines and fails on a missed target.
UNIT_TESTS += iq iq_sensor

# $(call iq_sources,cfg)
iq_sources = rtl/pkg/wk_cfg_pkg_$(1).sv rtl/pkg/wk_pkg.sv rtl/isu/wk_isu_pkg.sv \
             rtl/common/wk_arb_fixed.sv rtl/common/wk_find_first_n.sv rtl/isu/wk_iq_alloc.sv \
             rtl/isu/wk_iq_age.sv rtl/isu/wk_issue_queue.sv -f dv/assertions/isu/wk_isu_sva.f \
             +incdir+dv/unit/iq dv/unit/iq/wk_iq_tb_pkg.sv dv/unit/iq/tb_iq.sv

test-iq:
	@$(call verilator_test,iq,tb_iq,$(call iq_sources,edge),+verilator+seed+41)

test-iq_sensor:
	@$(call verilator_test,iq_sensor,tb_iq,$(call iq_sources,sensor),+verilator+seed+42)
