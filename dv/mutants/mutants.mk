# Mutants (doc/testbench.rst, "Mutants"): one-line RTL faults planted into copies of the
# repository, never into the product, each run against the check of its table row.
#
#   make mutant-<id>   mutant <id> in $(BUILD_DIR)/mutants/<id> (its own build folder there);
#                      passes when its check fails at run time (killed)
#   make mutants       every mutant (run make with -j2: two copies at a time), then passes when
#                      every mutant is killed, apart from at most two waived in the table
#
# The copies link this build folder's Spike installation instead of installing their own.

MUTANT_TABLE := dv/mutants/wk_mutants.tsv
MUTANT_IDS := $(shell awk -F '\t' '$$1 ~ /^[0-9]+$$/ { print $$1 }' $(MUTANT_TABLE))
MUTANT_CHECKS := $(addprefix mutant-,$(MUTANT_IDS))

.PHONY: mutants $(MUTANT_CHECKS)

$(MUTANT_CHECKS): mutant-%: $(WK_SPIKE_STAMP)
	@$(call run_check,$@,SPIKE_FROM=$(BUILD_DIR) dv/mutants/wk_mutant.sh run $(MUTANT_TABLE) $* \
	  $(BUILD_DIR)/mutants/$*)

mutants: $(MUTANT_CHECKS)
	@$(call run_check,mutants,dv/mutants/wk_mutant.sh judge $(MUTANT_TABLE) $(RESULTS))
