# every row of dv/mutants/mutants.tsv, each on its own copy of the tree
MUTANT_JOBS ?= 4

.PHONY: mutants
mutants:
	MUTANT_DIR=$(BUILD_DIR)/mutants RUN_JOBS=$(MUTANT_JOBS) scripts/mutants_run.sh
