# Directed unit test of the D-cache stream prefetcher wk_dc_pf (doc/testplan.rst, D-cache
# stream prefetcher unit test): dc_pf on edge-application, dc_pf_sensor on sensor-gateway,
# whatever CFG is.
UNIT_TESTS += dc_pf dc_pf_sensor

# $(call dc_pf_sources,cfg)
dc_pf_sources = rtl/pkg/wk_cfg_pkg_$(1).sv rtl/pkg/wk_pkg.sv rtl/dcache/wk_dc_pkg.sv \
                rtl/dcache/wk_dc_pf.sv dv/unit/dc_pf/tb_dc_pf.sv

test-dc_pf:
	@$(call verilator_test,dc_pf,tb_dc_pf,$(call dc_pf_sources,edge),+verilator+seed+71)

test-dc_pf_sensor:
	@$(call verilator_test,dc_pf_sensor,tb_dc_pf,$(call dc_pf_sources,sensor),+verilator+seed+72)
