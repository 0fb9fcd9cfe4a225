# mutants: every row of dv/mutants/mutants.tsv on its own copy of the tree
# mutants-ci: only the rows whose test passes on the unmutated tree

MUTANT_JOBS ?= 4
MUTANT_TIMEOUT ?= 1800

.PHONY: mutants mutants-ci

mutants:
	dv/mutants/run.sh --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --work $(BUILD)/mutants

mutants-ci:
	dv/mutants/run.sh --ci --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --work $(BUILD)/mutants
