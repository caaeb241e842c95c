# Unit test of wk_rst_gen, the edge-asserted reset cell (see doc/common.rst, unit tests).
UNIT_TESTS += common_rst

test-common_rst:
	@$(call verilator_test,common_rst,tb_common_rst,$(COMMON_TB_SOURCES) \
	  dv/unit/common_rst/common_rst_model_pkg.sv \
	  dv/unit/common_rst/tb_common_rst.sv,+verilator+seed+17)
