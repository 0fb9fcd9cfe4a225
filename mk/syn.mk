# synthesis and unit layout through the OpenROAD flow on ASAP7

SYN_BUILD = $(abspath $(BUILD)/syn)
PNR_BUILD = $(abspath $(BUILD)/pnr)
PNR_UNITS ?= pd_dec pd_dec_rev pd_wds pd_qos pd_haz pd_sf pd_hin pd_rsp pd_mem pd_map pd_csr \
	pd_rcfg pd_bg pd_tel
PNR_TARGET ?= finish
FLOW_CORES ?= $(shell nproc)
ORFS_BASE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk PD_ROOT=$(CURDIR)
ORFS = $(ORFS_BASE) NUM_CORES=$(FLOW_CORES)

# Detailed routing holds about 17 to 22 GB for these units with four threads
# and more with each further thread, so they take at most four cores. pd_wds
# has as many RAM macros as pd_rsp and is held to the same.
PNR_MAX_CORES_pd_qos = 4
PNR_MAX_CORES_pd_rsp = 4
PNR_MAX_CORES_pd_wds = 4
PNR_MAX_CORES_pd_sf = 4
PNR_MAX_CORES_pd_mem = 4
PNR_MAX_CORES_pd_tel = 4
pnr_cores = $(shell n=$(FLOW_CORES); m=$(PNR_MAX_CORES_$(1)); \
	[ -n "$$m" ] && [ "$$n" -gt "$$m" ] && n=$$m; echo $$n)
SYN_SECTIONS = design: cells: area: setup hold worst units

.PHONY: synth pnr flow-check

flow-check:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME must name the OpenROAD flow directory"; exit 1; }

# The flow's run target pipes through tee and hides the exit status, so
# the summary is removed first and every section is checked afterwards.
synth: flow-check
	@mkdir -p $(SYN_BUILD)
	rm -f $(SYN_BUILD)/summary.txt $(SYN_BUILD)/timing.rpt
	$(ORFS) WORK_HOME=$(SYN_BUILD) DESIGN_NAME=pd_top synth
	PD_SUMMARY=$(SYN_BUILD)/summary.txt PD_TIMING=$(SYN_BUILD)/timing.rpt \
		$(ORFS) WORK_HOME=$(SYN_BUILD) DESIGN_NAME=pd_top run \
		RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=sta > $(SYN_BUILD)/sta.log 2>&1
	@for section in $(SYN_SECTIONS); do \
		grep -q "^$$section" $(SYN_BUILD)/summary.txt 2>/dev/null \
			|| { echo "synth: summary has no '$$section' (see $(SYN_BUILD)/sta.log)"; exit 1; }; \
	done
	@grep -q "Startpoint" $(SYN_BUILD)/summary.txt || { echo "synth: no timed path"; exit 1; }
	cat $(SYN_BUILD)/summary.txt

# One flow run per unit, each its own design from the shared configuration.
# A failed unit does not stop the others, so one run reports every unit.
pnr: flow-check
	@failed=""; \
	for unit in $(PNR_UNITS); do \
		$(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	syn/pnr_summary.sh $(PNR_BUILD) $(PNR_UNITS); summary=$$?; \
	[ -z "$$failed" ] || echo "pnr: flow failed for$$failed"; \
	[ -z "$$failed" ] && [ $$summary -eq 0 ]

# The defines name the size a unit was built at, and run.txt its cores and
# wall-clock seconds, for the summary.
pnr-%: flow-check
	@mkdir -p $(PNR_BUILD)/$*
	rm -f $(PNR_BUILD)/$*/run.txt
	$(ORFS) WORK_HOME=$(PNR_BUILD)/$* DESIGN_NAME=$* print-VERILOG_DEFINES > $(PNR_BUILD)/$*/defines.txt
	start=$$(date +%s); \
	$(ORFS_BASE) NUM_CORES=$(call pnr_cores,$*) WORK_HOME=$(PNR_BUILD)/$* DESIGN_NAME=$* $(PNR_TARGET) \
		> $(PNR_BUILD)/$*/flow.log 2>&1 || { tail -30 $(PNR_BUILD)/$*/flow.log; exit 1; }; \
	echo "$(call pnr_cores,$*) $$(( $$(date +%s) - start ))" > $(PNR_BUILD)/$*/run.txt

# gate-level checks on pd_top synthesized at the reduced sizes, outside CI
GATE_BUILD = $(abspath $(BUILD)/gate)
GATE_FLOW_NETLIST = $(GATE_BUILD)/flow/results/asap7/pd_top/base/1_2_yosys.v
GATE_NETLIST ?= $(GATE_FLOW_NETLIST)
GATE_INLINED = $(GATE_BUILD)/netlist/pd_top.v
GATE_TEST ?= smoke
GATE_SEED ?= 1
GATE_CYCLES ?= 3000
ASAP7_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_COMB = $(addprefix $(ASAP7_CELLS)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
	OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v)
GATE_RTL = $(wildcard rtl/*/*.v rtl/*/*/*.v rtl/include/*.vh) syn/config.mk
# Verilator is left out of the C++ build, where it would hold about 7 GB
# through an hour of compiling. Each C++ file is compiled on its own, because
# the default groups of about 100 MB each take the compiler past 2 GB apiece
# within a minute. -O0 halves the compile time, and the test is short.
GATE_VFLAGS = $(filter-out --binary,$(VFLAGS_SIM)) --main --exe --output-groups 0 -CFLAGS -O0 \
	-Wno-TIMESCALEMOD +define+PD_GATE
PYTHON ?= python3
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: gate gate-netlist gate-cells gate-sim gate-reset gate-reset-rtl

gate: gate-sim gate-reset

# always synthesizes again, where the checks below reuse an existing netlist
gate-netlist: flow-check
	@mkdir -p $(GATE_BUILD)/flow
	$(ORFS) WORK_HOME=$(GATE_BUILD)/flow DESIGN_NAME=pd_top PD_REDUCED_UNITS= \
		PD_EXTRA_DEFINES="-D PD_REDUCED_TRK" synth \
		> $(GATE_BUILD)/synth.log 2>&1 || { tail -30 $(GATE_BUILD)/synth.log; exit 1; }
	@test -s $(GATE_FLOW_NETLIST) || { echo "gate: no netlist at $(GATE_FLOW_NETLIST)"; exit 1; }

$(GATE_FLOW_NETLIST): $(GATE_RTL)
	$(MAKE) --no-print-directory gate-netlist

# Every standard cell is replaced by the logic of its platform model. Verilator
# inlines a million cell instances too slowly, and Icarus needs about 11 GB to
# elaborate them.
$(GATE_INLINED): $(GATE_NETLIST) dv/gate/inline_cells.py
	@mkdir -p $(dir $@)
	$(PYTHON) dv/gate/inline_cells.py $(GATE_NETLIST) $@.tmp $(ASAP7_COMB)
	mv $@.tmp $@

# each inlined cell against its platform model on every 0, 1 and x input
gate-cells:
	@mkdir -p $(GATE_BUILD)/cells
	$(PYTHON) dv/gate/inline_cells.py --cell-test $(GATE_BUILD)/cells/tb_gate_cells.v $(ASAP7_COMB)
	$(IVERILOG) -g2005 -s tb_gate_cells -o $(GATE_BUILD)/cells/sim.vvp $(GATE_BUILD)/cells/tb_gate_cells.v \
		$(ASAP7_COMB) > $(GATE_BUILD)/cells/build.log 2>&1 || { tail -20 $(GATE_BUILD)/cells/build.log; exit 1; }
	$(VVP) -n $(GATE_BUILD)/cells/sim.vvp > $(GATE_BUILD)/cells/run.log 2>&1 \
		|| { tail -20 $(GATE_BUILD)/cells/run.log; exit 1; }
	@grep -E "^(gate cells|GATE CELLS)" $(GATE_BUILD)/cells/run.log
	@grep -q "^GATE CELLS PASS" $(GATE_BUILD)/cells/run.log

# one top-level test on the netlist, with the testbench, scoreboard and reference model
gate-sim: gate-cells $(GATE_INLINED)
	@mkdir -p $(GATE_BUILD)/sim
	$(VERILATOR) $(GATE_VFLAGS) --top-module tb_top -Mdir $(GATE_BUILD)/sim $(GATE_INLINED) \
		-f dv/models/models.f -f dv/tb/files.f -o sim > $(GATE_BUILD)/sim/build.log 2>&1 \
		|| { tail -40 $(GATE_BUILD)/sim/build.log; exit 1; }
	$(MAKE) -C $(GATE_BUILD)/sim -f Vtb_top.mk -j $(JOBS) > $(GATE_BUILD)/sim/compile.log 2>&1 \
		|| { tail -40 $(GATE_BUILD)/sim/compile.log; exit 1; }
	echo "$(GATE_TEST) $(GATE_SEED)" > $(GATE_BUILD)/sim/list.txt
	$(TOP_RUN) $(GATE_BUILD)/sim/sim $(GATE_BUILD)/sim/list.txt $(GATE_BUILD)/sim 1

# from X, with idle inputs, every control output must be known in each cycle after reset
gate-reset: gate-cells $(GATE_INLINED)
	@mkdir -p $(GATE_BUILD)/reset
	$(IVERILOG) -g2012 -s tb_gate_reset -o $(GATE_BUILD)/reset/sim.vvp dv/gate/tb_gate_reset.v \
		dv/gate/gate_macros.v $(GATE_INLINED) > $(GATE_BUILD)/reset/build.log 2>&1 \
		|| { tail -40 $(GATE_BUILD)/reset/build.log; exit 1; }
	$(VVP) -n $(GATE_BUILD)/reset/sim.vvp +cycles=$(GATE_CYCLES) > $(GATE_BUILD)/reset/run.log 2>&1 \
		|| { tail -40 $(GATE_BUILD)/reset/run.log; exit 1; }
	@tail -4 $(GATE_BUILD)/reset/run.log
	@grep -q "^GATE RESET PASS" $(GATE_BUILD)/reset/run.log

# the same harness on the RTL, to show the check itself passes on a known-good design
GATE_RTL_F = $(shell cat $(TOP_F) $$(sed -n 's/^-f //p' $(TOP_F)))

gate-reset-rtl:
	@mkdir -p $(GATE_BUILD)/reset-rtl
	$(IVERILOG) -g2005 -s tb_gate_reset -o $(GATE_BUILD)/reset-rtl/sim.vvp \
		$(patsubst +incdir+%,-I %,$(sort $(filter +incdir+%,$(GATE_RTL_F)))) dv/gate/tb_gate_reset.v \
		$(filter %.v,$(GATE_RTL_F)) > $(GATE_BUILD)/reset-rtl/build.log 2>&1 \
		|| { tail -40 $(GATE_BUILD)/reset-rtl/build.log; exit 1; }
	$(VVP) -n $(GATE_BUILD)/reset-rtl/sim.vvp +cycles=$(GATE_CYCLES) > $(GATE_BUILD)/reset-rtl/run.log 2>&1 \
		|| { tail -40 $(GATE_BUILD)/reset-rtl/run.log; exit 1; }
	@tail -4 $(GATE_BUILD)/reset-rtl/run.log
	@grep -q "^GATE RESET PASS" $(GATE_BUILD)/reset-rtl/run.log
