# Unit test of wk_ram_1p and wk_ram_1r1w, flop and macro-tiled (see doc/common.rst, unit tests).
UNIT_TESTS += common_ram

test-common_ram:
	@$(call verilator_test,common_ram,tb_common_ram,$(COMMON_TB_SOURCES) \
	  dv/unit/common_ram/tb_common_ram.sv,+verilator+seed+13)
