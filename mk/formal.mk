# formal: every dv/formal/*.sby through SymbiYosys, one line per proof
# A proof that fails, errors, cannot decide or runs out of time fails the target.
# A counterexample from abc pdr is reported as FAIL even when sby cannot
# convert its trace and ends in ERROR.

FORMAL_DIR = $(abspath $(BUILD))/formal
FORMAL_PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_TIMEOUT ?= 300

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_DIR)
	@printf '%-18s %-6s %-16s %-15s %-8s %s\n' proof mode engine bound result time \
		| tee $(FORMAL_DIR)/summary.txt
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
		sby_file=dv/formal/$$proof.sby; \
		mode=$$(awk '$$1 == "mode" {print $$2}' $$sby_file); \
		depth=$$(awk '$$1 == "depth" {print $$2}' $$sby_file); \
		engine=$$(sed -n '/^\[engines\]/{n;p;}' $$sby_file); \
		case "$$mode:$$engine" in \
			prove:abc\ pdr) bound="unbounded" ;; \
			prove:*) bound="k-induction $${depth:-20}" ;; \
			*) bound="depth $${depth:-20}" ;; \
		esac; \
		start=$$(date +%s%N); \
		(cd dv/formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$$proof $$proof.sby) \
			> $(FORMAL_DIR)/$$proof.log 2>&1; \
		status=$$?; \
		tenths=$$(( ($$(date +%s%N) - start) / 100000000 )); \
		result=$$(awk '{print $$1; exit}' $(FORMAL_DIR)/$$proof/status 2>/dev/null); \
		if [ $$status -eq 124 ]; then result=TIMEOUT; fi; \
		if [ -z "$$result" ]; then result=ERROR; fi; \
		if grep -q 'returned FAIL' $(FORMAL_DIR)/$$proof.log; then result=FAIL; fi; \
		if [ "$$result" != PASS ] || [ $$status -ne 0 ]; then failed=1; fi; \
		printf '%-18s %-6s %-16s %-15s %-8s %d.%d s\n' $$proof $$mode "$$engine" "$$bound" $$result \
			$$((tenths / 10)) $$((tenths % 10)) \
			| tee -a $(FORMAL_DIR)/summary.txt; \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal: failed, logs in $(FORMAL_DIR)"; exit 1; fi
