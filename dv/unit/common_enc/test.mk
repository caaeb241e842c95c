# Unit test of wk_onehot_to_bin, wk_prio_enc and wk_find_first_n (see doc/common.rst).
UNIT_TESTS += common_enc

test-common_enc:
	@$(call verilator_test,common_enc,tb_common_enc,$(COMMON_TB_SOURCES) \
	  dv/unit/common_enc/tb_common_enc.sv,+verilator+seed+14)
