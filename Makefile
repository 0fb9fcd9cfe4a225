# Paide-PMC build and test entry points

SHELL := /bin/bash
BUILD ?= build
JOBS ?= 2
SEED ?= 1

VERILATOR ?= verilator
VFLAGS_SIM = --binary --timing --assert -j $(JOBS) --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN +incdir+rtl/include -O2 \
	-CFLAGS -O1 --build-jobs $(JOBS)

UNITS := $(notdir $(wildcard dv/unit/*))

.PHONY: all lint test elab model coverage formal mutants synth pnr unit-% clean

all: lint test elab

# unit testbench: dv/unit/NAME/tb_NAME.sv with its file list dv/unit/NAME/files.f
unit-%:
	@mkdir -p $(BUILD)/unit-$*
	$(VERILATOR) $(VFLAGS_SIM) --top-module tb_$* -Mdir $(BUILD)/unit-$* \
		-f dv/unit/$*/files.f dv/unit/$*/tb_$*.sv -o sim > $(BUILD)/unit-$*/build.log 2>&1 \
		|| (tail -40 $(BUILD)/unit-$*/build.log; exit 1)
	$(BUILD)/unit-$*/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)

clean:
	rm -rf $(BUILD)
