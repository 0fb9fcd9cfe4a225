FORMAL_DIR = $(abspath $(BUILD))/formal
FORMAL_DEEP_DIR = $(abspath $(BUILD))/formal-deep
FORMAL_TIMEOUT ?= 300
FORMAL_DEEP_TIMEOUT ?= 3600
FORMAL_JOBS ?= 1

.PHONY: formal formal-deep

# Every task of every .sby runs on its own, so a cover task that leaves a cover
# unreached fails the target like a failed proof. A counterexample from abc pdr
# counts as FAIL even when sby cannot convert its trace and ends in ERROR.
# The limit of a task is processor time for each of its processes, so that a
# loaded machine cannot cut a proof off, with four times as much wall-clock
# time as a backstop. A process stopped at its limit ends the task in ERROR.
# Up to FORMAL_JOBS tasks run at once. The summary lists them in file order.
# $(1) folder of the .sby files, $(2) output folder, $(3) time limit per task
define formal_run
	@mkdir -p $(2)
	@header=$$(printf '%-18s %-9s %-6s %-16s %-15s %-8s %-10s %s' \
		proof task mode engine bound result wall cpu); \
	echo "$$header"; \
	sby_files="$(sort $(wildcard $(1)/*.sby))"; \
	if [ -z "$$sby_files" ]; then echo "formal: no proofs in $(1)"; exit 1; fi; \
	run_task() { \
		local proof=$$1 run=$$2 task_arg=$$3 mode depth engine bound start tenths status result cpu; \
		rm -f $(2)/$$run.ok $(2)/$$run.line; \
		sby --dumpcfg $$proof.sby $$task_arg > $(2)/$$run.cfg; \
		mode=$$(awk '$$1 == "mode" {print $$2}' $(2)/$$run.cfg); \
		depth=$$(awk '$$1 == "depth" {print $$2}' $(2)/$$run.cfg); \
		engine=$$(sed -n '/^\[engines\]/{n;p;}' $(2)/$$run.cfg); \
		case "$$mode:$$engine" in \
			prove:abc\ pdr) bound="unbounded" ;; \
			prove:*) bound="k-induction $${depth:-20}" ;; \
			*) bound="depth $${depth:-20}" ;; \
		esac; \
		start=$$(date +%s%N); \
		(ulimit -t $(3) && TMPDIR=/tmp timeout $$((4 * $(3))) \
			sby -f -d $(2)/$$run $$proof.sby $$task_arg > $(2)/$$run.log 2>&1; \
			status=$$?; times > $(2)/$$run.times; exit $$status); \
		status=$$?; \
		tenths=$$(( ($$(date +%s%N) - start) / 100000000 )); \
		cpu=$$(awk 'NR == 2 { split($$1, u, /[ms]/); split($$2, s, /[ms]/); \
			printf "%.1f s", 60 * u[1] + u[2] + 60 * s[1] + s[2] }' $(2)/$$run.times); \
		result=$$(awk '{print $$1; exit}' $(2)/$$run/status 2>/dev/null); \
		if [ $$status -eq 124 ]; then result=TIMEOUT; fi; \
		if [ -z "$$result" ]; then result=ERROR; fi; \
		if grep -q 'returned FAIL' $(2)/$$run.log; then result=FAIL; fi; \
		if [ "$$result" = PASS ] && [ $$status -eq 0 ]; then touch $(2)/$$run.ok; fi; \
		printf '%-18s %-9s %-6s %-16s %-15s %-8s %-10s %s\n' "$$proof" "$${task_arg:--}" "$${mode:--}" \
			"$${engine:--}" "$$bound" "$$result" "$$((tenths / 10)).$$((tenths % 10)) s" "$${cpu:-?}" \
			| tee $(2)/$$run.line; \
	}; \
	cd $(1) || exit 1; \
	runs=(); \
	for sby_file in $$sby_files; do \
		proof=$$(basename $$sby_file .sby); \
		if ! tasks=$$(sby --dumptasks $$sby_file); then \
			printf '%-18s %-9s %-6s %-16s %-15s %-8s\n' $$proof - - - - ERROR \
				| tee $(2)/$$proof.line; \
			rm -f $(2)/$$proof.ok; runs+=($$proof); continue; \
		fi; \
		for task in $${tasks:--}; do \
			if [ "$$task" = - ]; then run=$$proof; task_arg=; else run=$${proof}_$$task; task_arg=$$task; fi; \
			runs+=($$run); \
			while [ $$(jobs -rp | wc -l) -ge $(FORMAL_JOBS) ]; do wait -n; done; \
			run_task $$proof $$run "$$task_arg" & \
		done; \
	done; \
	wait; \
	failed=0; \
	echo "$$header" > $(2)/summary.txt; \
	for run in "$${runs[@]}"; do \
		cat $(2)/$$run.line >> $(2)/summary.txt 2>/dev/null; \
		if [ ! -e $(2)/$$run.ok ]; then failed=1; fi; \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal: failed, logs in $(2)"; exit 1; fi
endef

formal:
	$(call formal_run,$(CURDIR)/dv/formal,$(FORMAL_DIR),$(FORMAL_TIMEOUT))

# proofs too long for CI, run by hand
formal-deep:
	$(call formal_run,$(CURDIR)/dv/formal/deep,$(FORMAL_DEEP_DIR),$(FORMAL_DEEP_TIMEOUT))
