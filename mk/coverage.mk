# coverage: one instrumented build of every unit bench and of the top level, every test of
# the top-level list run once on it with its checks and figures, and the report merged from
# the databases of those runs

COV_DIR := $(BUILD)/cov
COV_MIN ?= 90
# The top-level build is the longest step, and Verilator splits its C++ into
# as many compile units as it has build jobs, so it gets the test jobs.
COV_TOP_BUILD_JOBS ?= $(TOP_JOBS)
COV_UNITS ?= $(UNITS)
COV_TOP_LIST ?= $(TOP_LIST)
COV_VLT := dv/coverage/coverage.vlt
COV_EXCLUDE := dv/coverage/exclusions.txt
COV_POINTS := dv/coverage/cover_points.txt
COV_REPORT := dv/coverage/cov_report.py
VERILATOR_COVERAGE ?= verilator_coverage

# the longest runs start first, so they do not finish alone at the end
COV_FIRST ?= sf_omh_owned_lines bg_reset_release bg_reset_dirty_add dirty_reuse release_inflight sf_shared_flood share_shared

COV_FLAGS = --coverage-line --coverage-user $(COV_VLT)

# Unit benches are built exactly as the planted faults build them (mk/mutants.mk), so
# the faulted copies find every unfaulted file in the compiler cache.
COV_UNIT_FLAGS = $(COV_FLAGS) -fno-inline -fno-dfg --output-groups 0
COV_FILE = +verilator+coverage+file+

COV_TOP_RUNS = $(shell grep -v -E '^\s*(\#|$$)' $(COV_TOP_LIST) | awk '{print $$1 "-" $$2}')
COV_DATS = $(addprefix $(COV_DIR)/dat/top-,$(addsuffix .dat,$(COV_TOP_RUNS))) \
	$(addprefix $(COV_DIR)/dat/unit-,$(addsuffix .dat,$(COV_UNITS)))

.PHONY: coverage cov-top cov-units cov-report cov-clean-runs

# Every run is made even when one fails, and the report then counts the failures.
coverage: cov-clean-runs
	@status=0; \
	$(MAKE) --no-print-directory -k cov-top cov-units || status=1; \
	$(MAKE) --no-print-directory cov-report || status=1; \
	exit $$status

# databases, logs and verdicts of earlier runs never count
cov-clean-runs:
	@rm -rf $(COV_DIR)/dat $(COV_DIR)/log
	@mkdir -p $(COV_DIR)/dat $(COV_DIR)/log

# top level
$(COV_DIR)/top/sim: rtl/pd_top.f $(COV_VLT) $(wildcard rtl/*/*.f rtl/*/*.v rtl/*/*.vh dv/sva/*.sv \
		dv/tb/*.sv dv/tb/*.svh dv/tb/*.f)
	@mkdir -p $(COV_DIR)/top $(COV_DIR)/log
	@rm -f $@
	$(VERILATOR) $(VFLAGS_SIM) -j $(COV_TOP_BUILD_JOBS) --build-jobs $(COV_TOP_BUILD_JOBS) $(COV_FLAGS) \
		--top-module tb_top -Mdir $(COV_DIR)/top -f rtl/pd_top.f \
		$(TOP_SVA) -f dv/tb/files.f -o sim > $(COV_DIR)/top/build.log 2>&1 \
		|| { tail -40 $(COV_DIR)/top/build.log; echo "FAIL top-level build (log $(COV_DIR)/top/build.log)" \
		>> $(COV_DIR)/log/summary.txt; exit 1; }

# A run passes when the simulation ends without error, its closing line counts no failure and
# no figure misses its target. Each prints its verdict, its closing line and its figures.
cov-top: $(COV_DIR)/top/sim
	@mkdir -p $(COV_DIR)/dat $(COV_DIR)/log
	@rm -f $(COV_DIR)/dat/top-*.dat $(COV_DIR)/log/summary.txt
	@grep -v -E '^\s*(#|$$)' $(COV_TOP_LIST) | awk -v first="$(COV_FIRST)" \
		'BEGIN { n = split(first, f, " "); for (i = 1; i <= n; i++) lead[f[i]] = 1 } \
		{ if ($$1 in lead) print $$1, $$2; else rest[++m] = $$1 " " $$2 } \
		END { for (i = 1; i <= m; i++) print rest[i] }' | \
		xargs -P $(TOP_JOBS) -L 1 sh -c \
		'log=$(COV_DIR)/log/$$0-$$1.log; \
		$(COV_DIR)/top/sim +test=$$0 +seed=$$1 +verilator+seed+$$1 +verilator+rand+reset+2 \
			$(COV_FILE)$(COV_DIR)/dat/top-$$0-$$1.dat > $$log 2>&1; rc=$$?; \
		close=$$(grep -o -E "^[0-9]+ passed, [0-9]+ failed" $$log | tail -1); \
		if [ $$rc -eq 0 ] && echo "$$close" | grep -q " 0 failed$$" && ! grep -q -E "^PERF .* FAIL$$" $$log; \
		then echo "PASS $$0 seed $$1 $$close"; \
		else echo "FAIL $$0 seed $$1 (log $$log)"; grep -m 5 -E "^ERROR|%Error|%Fatal" $$log; fi; \
		grep -E "^(PERF|FIGURE)" $$log; true' | tee $(COV_DIR)/log/summary.txt
	@! grep -q '^FAIL' $(COV_DIR)/log/summary.txt || { echo "make coverage: FAIL, a top-level test failed"; exit 1; }

# unit benches, each with its verdict in the log directory
cov-unit-%:
	@mkdir -p $(COV_DIR)/unit-$* $(COV_DIR)/dat $(COV_DIR)/log
	@rm -f $(COV_DIR)/dat/unit-$*.dat $(COV_DIR)/log/unit-$*.txt
	@$(VERILATOR) $(VFLAGS_SIM) $(COV_UNIT_FLAGS) --top-module tb_$* -Mdir $(COV_DIR)/unit-$* \
		-f dv/unit/$*/files.f dv/unit/$*/tb_$*.sv -o sim > $(COV_DIR)/unit-$*/build.log 2>&1 \
		|| { tail -40 $(COV_DIR)/unit-$*/build.log; \
		echo "FAIL unit-$* build (log $(COV_DIR)/unit-$*/build.log)" | tee $(COV_DIR)/log/unit-$*.txt; \
		exit 1; }
	@$(COV_DIR)/unit-$*/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) \
		$(COV_FILE)$(COV_DIR)/dat/unit-$*.dat > $(COV_DIR)/unit-$*/run.log 2>&1; rc=$$?; \
		close=$$(grep -o -E "^[0-9]+ passed, [0-9]+ failed" $(COV_DIR)/unit-$*/run.log | tail -1); \
		if [ $$rc -eq 0 ] && echo "$$close" | grep -q " 0 failed$$"; then \
			echo "PASS unit-$* seed $(SEED) $$close" | tee $(COV_DIR)/log/unit-$*.txt; \
		else \
			tail -20 $(COV_DIR)/unit-$*/run.log; \
			echo "FAIL unit-$* seed $(SEED) (log $(COV_DIR)/unit-$*/run.log)" | tee $(COV_DIR)/log/unit-$*.txt; \
			exit 1; \
		fi

cov-units: $(addprefix cov-unit-,$(COV_UNITS))

# Every listed run must have passed and left a database, and the report fails below the
# minimum, on a cover point never hit and on a database it cannot read.
cov-report:
	@fail=0; \
	for u in $(COV_UNITS); do \
		grep -q '^PASS' $(COV_DIR)/log/unit-$$u.txt 2>/dev/null || \
			{ echo "make coverage: FAIL, unit-$$u did not pass"; fail=1; }; \
	done; \
	for r in $(COV_TOP_RUNS); do \
		name=$${r%-*}; seed=$${r##*-}; \
		grep -q "^PASS $$name seed $$seed " $(COV_DIR)/log/summary.txt 2>/dev/null || \
			{ echo "make coverage: FAIL, top-level test $$name seed $$seed did not pass"; fail=1; }; \
	done; \
	for f in $(COV_DATS); do \
		test -s $$f || { echo "make coverage: FAIL, no coverage database $$f"; fail=1; }; \
	done; \
	[ $$fail -eq 0 ]
	@echo "$(VERILATOR_COVERAGE): merging $(words $(COV_DATS)) databases into $(COV_DIR)/merged.dat"
	@$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DATS)
	@set -o pipefail; python3 $(COV_REPORT) --min $(COV_MIN) --exclude $(COV_EXCLUDE) \
		--points $(COV_POINTS) --filelist $(TOP_F) $(COV_DATS) \
		| tee $(COV_DIR)/report.txt
