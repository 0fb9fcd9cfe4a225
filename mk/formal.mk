FORMAL_DIR = $(abspath $(BUILD))/formal
FORMAL_DEEP_DIR = $(abspath $(BUILD))/formal-deep
FORMAL_TIMEOUT ?= 300
FORMAL_DEEP_TIMEOUT ?= 3600

.PHONY: formal formal-deep

# Every task of every .sby runs on its own, so a cover task that leaves a cover
# unreached fails the target like a failed proof. A counterexample from abc pdr
# counts as FAIL even when sby cannot convert its trace and ends in ERROR.
# The limit of a task is processor time for each of its processes, so that a
# loaded machine cannot cut a proof off, with four times as much wall-clock
# time as a backstop. A process stopped at its limit ends the task in ERROR.
# $(1) folder of the .sby files, $(2) output folder, $(3) time limit per task
define formal_run
	@mkdir -p $(2)
	@printf '%-18s %-6s %-6s %-16s %-15s %-8s %s\n' proof task mode engine bound result time \
		| tee $(2)/summary.txt
	@failed=0; \
	sby_files="$(sort $(wildcard $(1)/*.sby))"; \
	if [ -z "$$sby_files" ]; then echo "formal: no proofs in $(1)"; exit 1; fi; \
	for sby_file in $$sby_files; do \
		proof=$$(basename $$sby_file .sby); \
		if ! tasks=$$(sby --dumptasks $$sby_file); then \
			printf '%-18s %-6s %-6s %-16s %-15s %-8s\n' $$proof - - - - ERROR | tee -a $(2)/summary.txt; \
			failed=1; continue; \
		fi; \
		for task in $${tasks:--}; do \
			if [ "$$task" = - ]; then run=$$proof; task_arg=; else run=$${proof}_$$task; task_arg=$$task; fi; \
			sby --dumpcfg $$sby_file $$task_arg > $(2)/$$run.cfg; \
			mode=$$(awk '$$1 == "mode" {print $$2}' $(2)/$$run.cfg); \
			depth=$$(awk '$$1 == "depth" {print $$2}' $(2)/$$run.cfg); \
			engine=$$(sed -n '/^\[engines\]/{n;p;}' $(2)/$$run.cfg); \
			case "$$mode:$$engine" in \
				prove:abc\ pdr) bound="unbounded" ;; \
				prove:*) bound="k-induction $${depth:-20}" ;; \
				*) bound="depth $${depth:-20}" ;; \
			esac; \
			start=$$(date +%s%N); \
			(cd $(1) && ulimit -t $(3) && TMPDIR=/tmp timeout $$((4 * $(3))) \
				sby -f -d $(2)/$$run $$proof.sby $$task_arg) \
				> $(2)/$$run.log 2>&1; \
			status=$$?; \
			tenths=$$(( ($$(date +%s%N) - start) / 100000000 )); \
			result=$$(awk '{print $$1; exit}' $(2)/$$run/status 2>/dev/null); \
			if [ $$status -eq 124 ]; then result=TIMEOUT; fi; \
			if [ -z "$$result" ]; then result=ERROR; fi; \
			if grep -q 'returned FAIL' $(2)/$$run.log; then result=FAIL; fi; \
			if [ "$$result" != PASS ] || [ $$status -ne 0 ]; then failed=1; fi; \
			printf '%-18s %-6s %-6s %-16s %-15s %-8s %d.%d s\n' $$proof $${task_arg:--} $$mode "$$engine" \
				"$$bound" $$result $$((tenths / 10)) $$((tenths % 10)) \
				| tee -a $(2)/summary.txt; \
		done; \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal: failed, logs in $(2)"; exit 1; fi
endef

formal:
	$(call formal_run,$(CURDIR)/dv/formal,$(FORMAL_DIR),$(FORMAL_TIMEOUT))

# proofs too long for CI, run by hand
formal-deep:
	$(call formal_run,$(CURDIR)/dv/formal/deep,$(FORMAL_DEEP_DIR),$(FORMAL_DEEP_TIMEOUT))
