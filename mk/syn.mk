# synthesis and unit layout through the OpenROAD flow on ASAP7

SYN_BUILD = $(abspath $(BUILD)/syn)
PNR_BUILD = $(abspath $(BUILD)/pnr)
PNR_UNITS ?= pd_dec pd_qos pd_haz pd_sf pd_hin pd_rsp pd_mem pd_map pd_csr pd_rcfg pd_bg pd_tel
PNR_TARGET ?= finish
FLOW_CORES ?= $(shell nproc)
ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk PD_ROOT=$(CURDIR) NUM_CORES=$(FLOW_CORES)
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

# one flow run per unit, each its own design from the shared configuration
pnr: flow-check $(addprefix pnr-,$(PNR_UNITS))
	syn/pnr_summary.sh $(PNR_BUILD) $(PNR_UNITS)

pnr-%: flow-check
	@mkdir -p $(PNR_BUILD)/$*
	$(ORFS) WORK_HOME=$(PNR_BUILD)/$* DESIGN_NAME=$* $(PNR_TARGET) > $(PNR_BUILD)/$*/flow.log 2>&1 \
		|| { tail -30 $(PNR_BUILD)/$*/flow.log; exit 1; }
