# Unit test of wk_cdc_fifo (see doc/common.rst, unit tests).
UNIT_TESTS += common_cdc_fifo

test-common_cdc_fifo:
	@$(call verilator_test,common_cdc_fifo,tb_common_cdc_fifo,$(COMMON_TB_SOURCES) \
	  dv/unit/common_cdc_fifo/tb_common_cdc_fifo.sv,+verilator+seed+16)
