# mutants: every row of dv/mutants/mutants.tsv on its own copy of the tree
# mutants-ci: only the rows whose test passes on the unmutated tree

MUTANT_JOBS ?= $(shell nproc)
MUTANT_TIMEOUT ?= 1800

.PHONY: mutants mutants-ci

# Builds made by the runner keep every module in its own generated files, so
# an unfaulted module compiles to the same object in every copy and the
# runner's compiler cache can hand it back. The data-flow optimizer is off
# because it numbers its temporaries across modules, and a fault in one
# module would rename members of the others.
ifdef MUTANT_BUILD
VFLAGS_SIM += -fno-inline -fno-dfg --output-groups 0
export OBJCACHE = $(MUTANT_OBJCACHE)
endif

mutants:
	dv/mutants/run.sh --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --work $(BUILD)/mutants

mutants-ci:
	dv/mutants/run.sh --ci --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --work $(BUILD)/mutants
