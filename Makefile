# Paide-PMC build and test entry points

SHELL := /bin/bash
BUILD ?= build
JOBS ?= 2
SEED ?= 1
export TMPDIR ?= /tmp

VERILATOR ?= verilator
YOSYS ?= yosys
SLANG ?= slang

TOP := pd_top
TOP_F := rtl/pd_top.f

VFLAGS_SIM = --binary --timing --assert -j $(JOBS) --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN +incdir+rtl/include \
	--build-jobs $(JOBS) $(VFLAGS_OPT)

# The code that runs once (coverage tables, initial blocks, settle) is a third of the
# generated C++ and is compiled without optimization, which saves most of the build time.
# Class constructors land there too, so a testbench that makes many objects runs a few
# percent slower.
VFLAGS_OPT = -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1

# compiler cache under the build directory, shared by every build of the tree and by the
# planted faults, so it works on a clean machine with no usable home directory
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
endif
ifeq ($(CCACHE_DIR),)
export CCACHE_DIR := $(abspath $(BUILD))/ccache
endif
ifeq ($(CCACHE_BASEDIR),)
export CCACHE_BASEDIR := $(CURDIR)
endif
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE ?= 8G

# unit benches listed as known issues run only with test-units-known
KNOWN_UNITS := $(shell grep -v -E '^\s*(\#|$$)' dv/tests/known_units.txt 2>/dev/null | awk '{print $$1}')
UNITS := $(filter-out $(KNOWN_UNITS),$(sort $(notdir $(wildcard dv/unit/*))))

.PHONY: all lint lint-verilator lint-slang lint-tb lint-header test test-units test-units-known elab model \
	coverage formal formal-deep mutants synth pnr gate clean

all: lint test elab

# lint: verilator -Wall and slang on the shipped build, waivers in the sources, slang on the
# testbenches, and the register header as strict C
lint: lint-verilator lint-slang lint-tb lint-header

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(TOP_F)

lint-slang:
	$(SLANG) --top $(TOP) -f $(TOP_F) -Wextra -Werror --error-limit 50

# The top-level testbench at both table sizes and every unit bench, each as Verilator reads it.
# The RTL has no time scale, so it takes the one of the testbench.
# The reduced build is read without -Wextra, because two map RAM ports of the RTL truncate
# their address at that size.
TB_SLANG = $(SLANG) -q --timescale 1ns/1ps -Werror --error-limit 50

lint-tb:
	@status=0; \
	echo "slang tb_top"; \
	$(TB_SLANG) -Wextra --top tb_top -f $(TOP_F) $(TOP_SVA) -f dv/tb/files.f || status=1; \
	echo "slang tb_top +define+PD_REDUCED"; \
	$(TB_SLANG) +define+PD_REDUCED --top tb_top -f $(TOP_F) $(TOP_SVA) -f dv/tb/files.f || status=1; \
	for unit in $(notdir $(wildcard dv/unit/*)); do \
	  echo "slang tb_$$unit"; \
	  $(TB_SLANG) -Wextra --top tb_$$unit -f dv/unit/$$unit/files.f dv/unit/$$unit/tb_$$unit.sv || status=1; \
	done; \
	exit $$status

# A macro body is parsed only where it is expanded, so every macro of the header is
# used once in a generated file, with 0 for each argument.
# The header's addresses, fields, resets and codes are then compared with the register
# tables of the specification.
lint-header:
	@mkdir -p $(BUILD)/lint
	{ echo '#include "pd_regs.h"'; \
	  $(CC) -std=c99 -dM -E sw/pd_regs.h | awk '$$2 ~ /^PD_/ && NF > 2 { \
	    use = $$2; gsub(/[a-z][a-z0-9_]*/, "0", use); \
	    print "const unsigned long long check_" ++n " = " use ";" }'; } > $(BUILD)/lint/pd_regs_use.c
	$(CC) -std=c99 -Wall -Wextra -Wpedantic -Werror -fsyntax-only -I sw $(BUILD)/lint/pd_regs_use.c
	$(CC) -std=c99 -Wall -Wextra -Wpedantic -Werror -O1 -I sw -o $(BUILD)/lint/pd_regs_dump \
	  dv/header/pd_regs_dump.c
	$(BUILD)/lint/pd_regs_dump > $(BUILD)/lint/pd_regs_dump.txt
	python3 dv/header/check_regs.py doc/interface.rst $(BUILD)/lint/pd_regs_dump.txt \
	  --header sw/pd_regs.h --source dv/header/pd_regs_dump.c

# elab: yosys reads the whole design; latches, loops, undriven and multiple drivers fail
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/elab.log -s syn/elab.ys

# unit testbench: dv/unit/NAME/tb_NAME.sv with its file list dv/unit/NAME/files.f
unit-%:
	@mkdir -p $(BUILD)/unit-$*
	$(VERILATOR) $(VFLAGS_SIM) --top-module tb_$* -Mdir $(BUILD)/unit-$* \
		-f dv/unit/$*/files.f dv/unit/$*/tb_$*.sv -o sim > $(BUILD)/unit-$*/build.log 2>&1 \
		|| (tail -40 $(BUILD)/unit-$*/build.log; exit 1)
	$(BUILD)/unit-$*/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)

test-units: $(addprefix unit-,$(UNITS))

test-units-known:
	-$(MAKE) --no-print-directory -k $(addprefix unit-,$(KNOWN_UNITS))

-include dv/tests/tests.mk
-include model/model.mk
-include mk/syn.mk
-include mk/mutants.mk
-include mk/formal.mk
-include mk/coverage.mk

test: test-units test-top

clean:
	rm -rf $(BUILD)
