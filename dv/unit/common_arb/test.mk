# Unit test of wk_arb_fixed and wk_arb_rr (see doc/common.rst, unit tests).
UNIT_TESTS += common_arb

test-common_arb:
	@$(call verilator_test,common_arb,tb_common_arb,$(COMMON_TB_SOURCES) \
	  dv/unit/common_arb/tb_common_arb.sv,+verilator+seed+12)
