TOP_DIR := $(BUILD)/top
TOP_SIM := $(TOP_DIR)/sim
TOP_LIST := dv/tests/top_tests.txt
TOP_KNOWN_LIST := dv/tests/known_tests.txt
TOP_SVA ?= $(wildcard dv/sva/*_sva.sv)
TOP_JOBS ?= $(JOBS)
TOP_RUN = dv/tests/run_top.sh

.PHONY: test-top test-top-known top-sim

top-sim: $(TOP_SIM)

$(TOP_SIM): rtl/pd_top.f $(wildcard rtl/*/*.f rtl/*/*.v rtl/*/*.vh dv/sva/*.sv dv/tb/*.sv dv/tb/*.svh dv/tb/*.f)
	@mkdir -p $(TOP_DIR)
	$(VERILATOR) $(VFLAGS_SIM) --top-module tb_top -Mdir $(TOP_DIR) -f rtl/pd_top.f $(TOP_SVA) \
		-f dv/tb/files.f -o sim > $(TOP_DIR)/build.log 2>&1 || (tail -40 $(TOP_DIR)/build.log; exit 1)

test-top: $(TOP_SIM)
	$(TOP_RUN) $(TOP_SIM) $(TOP_LIST) $(TOP_DIR) $(TOP_JOBS)

test-top-known: $(TOP_SIM)
	-$(TOP_RUN) $(TOP_SIM) $(TOP_KNOWN_LIST) $(TOP_DIR) $(TOP_JOBS)
