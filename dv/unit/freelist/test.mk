# Directed unit test of the free list's recovery, wk_freelist (doc/testplan.rst, free-list
# recovery unit test): freelist on edge-application, freelist_sensor on sensor-gateway,
# whatever CFG is.
UNIT_TESTS += freelist freelist_sensor

# $(call freelist_sources,cfg)
freelist_sources = rtl/pkg/wk_cfg_pkg_$(1).sv rtl/pkg/wk_pkg.sv rtl/dec/wk_freelist.sv \
                   dv/unit/freelist/tb_freelist.sv

test-freelist:
	@$(call verilator_test,freelist,tb_freelist,$(call freelist_sources,edge),+verilator+seed+73)

test-freelist_sensor:
	@$(call verilator_test,freelist_sensor,tb_freelist,$(call freelist_sources,sensor),\
	  +verilator+seed+74)
