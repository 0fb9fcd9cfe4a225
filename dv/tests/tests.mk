TOP_DIR := $(BUILD)/top
TOP_SIM := $(TOP_DIR)/sim
TOP_LIST := dv/tests/top_tests.txt
TOP_KNOWN_LIST := dv/tests/known_tests.txt
TOP_SVA ?= $(wildcard dv/sva/*_sva.sv)
TOP_JOBS ?= $(JOBS)
TOP_RUN = dv/tests/run_top.sh

# seed sweep of the random tests, outside CI
SWEEP_TESTS ?= all_hosts random_bp port_reset port_reset_inflight rst_global write_flood hammer access_err \
	rcfg_random release_port_reset unshare_regulated tel_random tel_hammer \
	proto_err write_err load_thr port_reset_commit rst_commit
SWEEP_SEEDS ?= $(shell seq 101 124)
SWEEP_DIR := $(TOP_DIR)/sweep

.PHONY: test-top test-top-known test-sweep top-sim

top-sim: $(TOP_SIM)

$(TOP_SIM): rtl/pd_top.f $(wildcard rtl/*/*.f rtl/*/*.v rtl/*/*.vh dv/sva/*.sv dv/tb/*.sv dv/tb/*.svh dv/tb/*.f)
	@mkdir -p $(TOP_DIR)
	$(VERILATOR) $(VFLAGS_SIM) --top-module tb_top -Mdir $(TOP_DIR) -f rtl/pd_top.f $(TOP_SVA) \
		-f dv/tb/files.f -o sim > $(TOP_DIR)/build.log 2>&1 || (tail -40 $(TOP_DIR)/build.log; exit 1)

test-top: $(TOP_SIM)
	$(TOP_RUN) $(TOP_SIM) $(TOP_LIST) $(TOP_DIR) $(TOP_JOBS)

test-top-known: $(TOP_SIM)
	-$(TOP_RUN) $(TOP_SIM) $(TOP_KNOWN_LIST) $(TOP_DIR)/known $(TOP_JOBS)

test-sweep: $(TOP_SIM)
	@mkdir -p $(SWEEP_DIR)
	@for t in $(SWEEP_TESTS); do for s in $(SWEEP_SEEDS); do echo "$$t $$s"; done; done > $(SWEEP_DIR)/list.txt
	$(TOP_RUN) $(TOP_SIM) $(SWEEP_DIR)/list.txt $(SWEEP_DIR) $(TOP_JOBS)

# the release tests that stop in the sanitize, run on to RELEASE_DONE with +to_done, outside CI
RELEASE_DONE_LIST := dv/tests/release_done_tests.txt
RELEASE_DONE_DIR := $(TOP_DIR)/release-done

.PHONY: test-release-done

test-release-done: $(TOP_SIM)
	TOP_PLUSARGS=+to_done $(TOP_RUN) $(TOP_SIM) $(RELEASE_DONE_LIST) $(RELEASE_DONE_DIR) $(TOP_JOBS)

# the share and guarantee targets in every 20,000-cycle window of a long run, outside CI
SHARE_LONG_CYCLES ?= 1000000
SHARE_LONG_DIR := $(TOP_DIR)/share-long

.PHONY: share-long

share-long: $(TOP_SIM)
	@mkdir -p $(SHARE_LONG_DIR)
	@for t in "perf_share 14" "perf_guarantee 15" "share_shared 114"; do \
		set -- $$t; \
		( $(TOP_SIM) +test=$$1 +seed=$$2 +verilator+seed+$$2 +verilator+rand+reset+2 +long_cycles=$(SHARE_LONG_CYCLES) \
			> $(SHARE_LONG_DIR)/$$1.log 2>&1; echo $$? > $(SHARE_LONG_DIR)/$$1.rc ) & \
	done; wait
	@grep -h -E '^(PERF|[0-9]+ (consecutive|offset) windows|window from)' $(SHARE_LONG_DIR)/perf_share.log \
		$(SHARE_LONG_DIR)/perf_guarantee.log $(SHARE_LONG_DIR)/share_shared.log
	@test "$$(cat $(SHARE_LONG_DIR)/perf_share.rc $(SHARE_LONG_DIR)/perf_guarantee.rc \
		$(SHARE_LONG_DIR)/share_shared.rc)" = "$$(printf '0\n0\n0')"

# the top-level testbench at the reduced layout sizes, in its own build, outside CI; entries marked
# known run first and do not fail the target
RED_DIR := $(BUILD)/top-reduced
RED_SIM := $(RED_DIR)/sim
RED_LIST := dv/tests/reduced_tests.txt

.PHONY: test-reduced top-sim-reduced

top-sim-reduced: $(RED_SIM)

$(RED_SIM): rtl/pd_top.f $(wildcard rtl/*/*.f rtl/*/*.v rtl/*/*.vh dv/sva/*.sv dv/tb/*.sv dv/tb/*.svh dv/tb/*.f)
	@mkdir -p $(RED_DIR)
	$(VERILATOR) $(VFLAGS_SIM) +define+PD_REDUCED --top-module tb_top -Mdir $(RED_DIR) -f rtl/pd_top.f $(TOP_SVA) \
		-f dv/tb/files.f -o sim > $(RED_DIR)/build.log 2>&1 || (tail -40 $(RED_DIR)/build.log; exit 1)

test-reduced: $(RED_SIM)
	@grep -v -E '^\s*(#|$$)' $(RED_LIST) | grep -v -w known > $(RED_DIR)/list.txt
	@grep -v -E '^\s*(#|$$)' $(RED_LIST) | grep -w known > $(RED_DIR)/known.txt || true
	@if [ -s $(RED_DIR)/known.txt ]; then $(TOP_RUN) $(RED_SIM) $(RED_DIR)/known.txt $(RED_DIR)/known $(TOP_JOBS) || true; fi
	$(TOP_RUN) $(RED_SIM) $(RED_DIR)/list.txt $(RED_DIR) $(TOP_JOBS)
