# mutants: every row of dv/mutants/mutants.tsv on its own copy of the tree
# mutants-ci: only the rows whose test passes on the unmutated tree

MUTANT_JOBS ?= $(shell nproc)
MUTANT_TIMEOUT ?= 1800
# processor seconds of an equivalence proof, all its processes together
MUTANT_PROOF_LIMIT ?= 600

.PHONY: mutants mutants-ci

# Builds made by the runner use the flags of the coverage unit builds, which keep
# every module in its own generated files and leave out the data-flow optimizer,
# because it numbers its temporaries across modules. An unfaulted module then
# compiles to the same object in every copy, and the shared compiler cache hands
# it back.
ifdef MUTANT_BUILD
VFLAGS_SIM += $(COV_UNIT_FLAGS)
endif

# extra runner options, such as taking the baselines from the coverage verdicts
MUTANT_BASELINE ?=

mutants:
	dv/mutants/run.sh --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --proof-limit $(MUTANT_PROOF_LIMIT) \
		--work $(BUILD)/mutants

mutants-ci:
	dv/mutants/run.sh --ci --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --proof-limit $(MUTANT_PROOF_LIMIT) \
		--work $(BUILD)/mutants $(MUTANT_BASELINE)
