# Formal proofs with SymbiYosys of common cells, the power controller's sequencer and the L1-BTB
# prefetch queue (doc/testplan.rst, Formal proofs; harnesses in dv/formal/<block>, their
# concurrent twins in dv/assertions/common, pmu and btbpf). Included by the Makefile.
#
#   make formal               every proof, then the summary of FORMAL_CHECKS
#   make formal-<block>       one block: every task (configuration) of dv/formal/<block>/*.sby
#   make formal-fifo_mutant   the harness of wk_fifo against a copy with a planted bug: sby must
#                             find the failure (a deliberate test bug, never in the product)
#
# dv/formal/wk_sby.sh runs the tasks and requires sby's exit status 0 and its PASS line, and in
# mode prove the k-induction proof line; each task works in $(BUILD_DIR)/formal-<block>/<task>.

FORMAL_BLOCKS := fifo arb_rr arb_fixed prio_enc onehot_to_bin find_first_n cdc_fifo pmu_seq \
                 btbpf_pfq
FORMAL_PROOFS := $(addprefix formal-,$(FORMAL_BLOCKS))
FORMAL_CHECKS := $(FORMAL_PROOFS) formal-fifo_mutant

.PHONY: formal $(FORMAL_CHECKS)

formal: $(FORMAL_CHECKS)
	@dv/summary.sh $(RESULTS) $(KNOWN_ISSUES) $(FORMAL_CHECKS)

$(FORMAL_PROOFS): formal-%:
	@$(call run_check,$@,dv/formal/wk_sby.sh pass dv/formal/$*/wk_$*.sby $(BUILD_DIR)/$@)

# Planted bug: both pointers wrap one slot early (at DEPTH - 2), so a FIFO holding DEPTH entries
# overwrites its oldest one. The copy and a copy of the .sby file that reads it are made in the
# build folder; the check fails if the edit did not apply or if sby does not report a failed
# assertion on the core's configuration.
FORMAL_MUTANT_DIR = $(BUILD_DIR)/formal-fifo_mutant
FORMAL_MUTANT_OLD := (DEPTH - 1)) ?
FORMAL_MUTANT_NEW := (DEPTH - 2)) ?

formal-fifo_mutant:
	@$(call run_check,$@,mkdir -p $(FORMAL_MUTANT_DIR)/rtl \
	  && sed -e 's/$(FORMAL_MUTANT_OLD)/$(FORMAL_MUTANT_NEW)/' rtl/common/wk_fifo.sv \
	  > $(FORMAL_MUTANT_DIR)/rtl/wk_fifo.sv \
	  && test \$$(grep -c -F '$(FORMAL_MUTANT_NEW)' $(FORMAL_MUTANT_DIR)/rtl/wk_fifo.sv) -eq 1 \
	  && sed -e 's|rtl/common/wk_fifo.sv|$(FORMAL_MUTANT_DIR)/rtl/wk_fifo.sv|' \
	  dv/formal/fifo/wk_fifo.sby > $(FORMAL_MUTANT_DIR)/wk_fifo_mutant.sby \
	  && test \$$(grep -c '$(FORMAL_MUTANT_DIR)/rtl/wk_fifo.sv' \
	  $(FORMAL_MUTANT_DIR)/wk_fifo_mutant.sby) -eq 1 \
	  && dv/formal/wk_sby.sh fail $(FORMAL_MUTANT_DIR)/wk_fifo_mutant.sby \
	  $(FORMAL_MUTANT_DIR) depth4_w93)
