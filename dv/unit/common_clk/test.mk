# Unit test of wk_clock_gate, wk_sync and wk_rst_sync (see doc/common.rst, unit tests).
UNIT_TESTS += common_clk

test-common_clk:
	@$(call verilator_test,common_clk,tb_common_clk,$(COMMON_TB_SOURCES) \
	  dv/unit/common_clk/tb_common_clk.sv,+verilator+seed+15)
