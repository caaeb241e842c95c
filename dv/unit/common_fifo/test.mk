# Unit test of wk_fifo (see doc/common.rst, unit tests).
UNIT_TESTS += common_fifo

test-common_fifo:
	@$(call verilator_test,common_fifo,tb_common_fifo,$(COMMON_TB_SOURCES) \
	  dv/unit/common_fifo/tb_common_fifo.sv,+verilator+seed+11)
