# Unit test of wk_decoder and wk_rvc_expand (doc/decode.rst, verification). The generator
# writes every RV64GC form into an assembly file with the expected fields; the GNU assembler
# (riscv64-unknown-elf-, from PATH or RISCV_PREFIX) encodes it; the testbench runs with
# FPU_PRESENT 0 and 1.
UNIT_TESTS += decoder

RISCV_PREFIX ?= riscv64-unknown-elf-
DECODER_DIR = $(BUILD_DIR)/decoder
DECODER_SRC = dv/unit/decoder
DECODER_RTL = rtl/pkg/wk_cfg_pkg_$(CFG).sv rtl/pkg/wk_pkg.sv rtl/dec/wk_rvc_expand.sv \
              rtl/dec/wk_decoder.sv

# $(call decoder_run,FPU_PRESENT)
decoder_run = $(VERILATOR) $(VERILATOR_TB_FLAGS) $(VERILATOR_COV_FLAGS) \
  --Mdir $(DECODER_DIR)/obj_fpu$(1) \
  --top-module tb_decoder -GFPU_PRESENT=$(1) $(DECODER_RTL) $(DECODER_SRC)/tb_decoder.sv \
  $(DECODER_SRC)/wk_ref_legal.cc \
  && $(DECODER_DIR)/obj_fpu$(1)/Vtb_decoder +verilator+rand+reset+2 +verilator+seed+5 \
  +vectors=$(DECODER_DIR)/vectors.txt $(call verilator_cov_file,decoder,fpu$(1))

test-decoder:
	@$(call run_check,decoder,$(call verilator_cov_clean,decoder) && mkdir -p $(DECODER_DIR) \
	  && python3 $(DECODER_SRC)/gen_decoder_cases.py rtl/pkg/wk_pkg.sv $(DECODER_DIR)/cases.S \
	     $(DECODER_DIR)/expect.txt 7 \
	  && $(RISCV_PREFIX)as -march=rv64gc -mabi=lp64d -o $(DECODER_DIR)/cases.o \
	     $(DECODER_DIR)/cases.S \
	  && $(RISCV_PREFIX)objcopy -O binary -j .text $(DECODER_DIR)/cases.o $(DECODER_DIR)/cases.bin \
	  && python3 $(DECODER_SRC)/merge_vectors.py $(DECODER_DIR)/cases.bin \
	     $(DECODER_DIR)/expect.txt $(DECODER_DIR)/vectors.txt \
	  && $(call decoder_run,0) && $(call decoder_run,1))
