# coverage: line and branch points of the RTL and the cover properties of the
# checkers, over the top-level test list and the unit benches

COV_DIR := $(BUILD)/cov
COV_MIN ?= 90
COV_UNITS ?= $(UNITS)
COV_TOP_LIST ?= $(TOP_LIST)
COV_VLT := dv/coverage/coverage.vlt
COV_EXCLUDE := dv/coverage/exclusions.txt
COV_POINTS := dv/coverage/cover_points.txt
COV_REPORT := dv/coverage/cov_report.py
VERILATOR_COVERAGE ?= verilator_coverage

COV_FLAGS = --coverage-line --coverage-user $(COV_VLT)
COV_FILE = +verilator+coverage+file+

COV_TOP_RUNS = $(shell grep -v -E '^\s*(\#|$$)' $(COV_TOP_LIST) | awk '{print $$1 "-" $$2}')
COV_DATS = $(addprefix $(COV_DIR)/dat/top-,$(addsuffix .dat,$(COV_TOP_RUNS))) \
	$(addprefix $(COV_DIR)/dat/unit-,$(addsuffix .dat,$(COV_UNITS)))

.PHONY: coverage cov-top cov-units cov-report

coverage: cov-top cov-units
	$(MAKE) --no-print-directory cov-report

# top-level test list, one database per run
$(COV_DIR)/top/sim: rtl/pd_top.f $(COV_VLT) $(wildcard rtl/*/*.f rtl/*/*.v rtl/*/*.vh dv/sva/*.sv \
		dv/tb/*.sv dv/tb/*.svh dv/tb/*.f)
	@mkdir -p $(COV_DIR)/top
	$(VERILATOR) $(VFLAGS_SIM) $(COV_FLAGS) --top-module tb_top -Mdir $(COV_DIR)/top -f rtl/pd_top.f \
		$(TOP_SVA) -f dv/tb/files.f -o sim > $(COV_DIR)/top/build.log 2>&1 \
		|| (tail -40 $(COV_DIR)/top/build.log; exit 1)

cov-top: $(COV_DIR)/top/sim
	@mkdir -p $(COV_DIR)/dat $(COV_DIR)/log
	@rm -f $(COV_DIR)/dat/top-*.dat
	@grep -v -E '^\s*(#|$$)' $(COV_TOP_LIST) | awk '{print $$1, $$2}' | xargs -P $(TOP_JOBS) -L 1 sh -c \
		'log=$(COV_DIR)/log/$$0-$$1.log; \
		if $(COV_DIR)/top/sim +test=$$0 +seed=$$1 +verilator+seed+$$1 +verilator+rand+reset+2 \
			$(COV_FILE)$(COV_DIR)/dat/top-$$0-$$1.dat > $$log 2>&1 \
			&& ! grep -q -E "^PERF .* FAIL$$" $$log; then echo "PASS $$0 seed $$1"; \
		else echo "FAIL $$0 seed $$1 (log $$log)"; fi' | tee $(COV_DIR)/log/summary.txt
	@! grep -q '^FAIL' $(COV_DIR)/log/summary.txt || (echo "make coverage: FAIL, a test failed"; exit 1)

# unit benches
cov-unit-%:
	@mkdir -p $(COV_DIR)/unit-$* $(COV_DIR)/dat
	@rm -f $(COV_DIR)/dat/unit-$*.dat
	$(VERILATOR) $(VFLAGS_SIM) $(COV_FLAGS) --top-module tb_$* -Mdir $(COV_DIR)/unit-$* \
		-f dv/unit/$*/files.f dv/unit/$*/tb_$*.sv -o sim > $(COV_DIR)/unit-$*/build.log 2>&1 \
		|| (tail -40 $(COV_DIR)/unit-$*/build.log; exit 1)
	$(COV_DIR)/unit-$*/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) \
		$(COV_FILE)$(COV_DIR)/dat/unit-$*.dat > $(COV_DIR)/unit-$*/run.log 2>&1 \
		|| (tail -20 $(COV_DIR)/unit-$*/run.log; echo "make coverage: FAIL, unit-$*"; exit 1)

cov-units: $(addprefix cov-unit-,$(COV_UNITS))

# merge and report; a run that left no database fails
cov-report:
	@for f in $(COV_DATS); do \
		test -s $$f || { echo "make coverage: FAIL, no coverage database $$f"; exit 1; }; \
	done
	@echo "$(VERILATOR_COVERAGE): merging $(words $(COV_DATS)) databases into $(COV_DIR)/merged.dat"
	@$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DATS)
	@set -o pipefail; python3 $(COV_REPORT) --min $(COV_MIN) --exclude $(COV_EXCLUDE) \
		--points $(COV_POINTS) --filelist $(TOP_F) $(COV_DIR)/merged.dat | tee $(COV_DIR)/report.txt
