# Unit test of wk_ifu with wk_decode behind it (doc/ifu.rst, verification): behavioural FTQ
# and line-read memory, a reference model of the instruction stream and resteers. Runs in both
# configurations, each with its own build.
UNIT_TESTS += ifu_fetch

IFU_FETCH_SRC = dv/unit/ifu_fetch
IFU_FETCH_TB = -f dv/assertions/common/wk_common_sva.f -f dv/assertions/ifu/wk_ifu_sva.f \
               $(IFU_FETCH_SRC)/ifu_image.sv $(IFU_FETCH_SRC)/ifu_ref.sv \
               $(IFU_FETCH_SRC)/ifu_line_mem.sv $(IFU_FETCH_SRC)/tb_ifu_fetch.sv

# $(call ifu_fetch_run,configuration)
ifu_fetch_run = $(VERILATOR) $(VERILATOR_TB_FLAGS) $(VERILATOR_COV_FLAGS) \
  --Mdir $(BUILD_DIR)/ifu_fetch/obj_$(1) \
  --top-module tb_ifu_fetch -f rtl/wk_$(1).f $(IFU_FETCH_TB) \
  && $(BUILD_DIR)/ifu_fetch/obj_$(1)/Vtb_ifu_fetch +verilator+rand+reset+2 +verilator+seed+3 \
  $(call verilator_cov_file,ifu_fetch,$(1))

test-ifu_fetch:
	@$(call run_check,ifu_fetch,$(call verilator_cov_clean,ifu_fetch) \
	  && $(call ifu_fetch_run,edge) && $(call ifu_fetch_run,sensor))
