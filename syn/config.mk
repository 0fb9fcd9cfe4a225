# OpenROAD flow configuration shared by synthesis and every unit layout
export PLATFORM = asap7
export DESIGN_NAME ?= pd_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

PD_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PD_ROOT ?= $(abspath $(PD_SYN_DIR)/..)

# Units past about 50,000 cells are laid out with the smaller tables of
# pd_params.vh (PD_REDUCED). Synthesis of pd_top keeps the release sizes.
# The parts of pd_qos take its sizes, so that they can be laid out one by one.
PD_QOS_PARTS = pd_qos_buf pd_qos_bg_buf pd_qos_regulators pd_qos_grant
PD_REDUCED_UNITS ?= pd_hin pd_rsp pd_qos pd_bg pd_sf pd_tel pd_rcfg $(PD_QOS_PARTS)

# sources from the macro and release file lists, one level of nesting
PD_F_LINES := $(shell cd $(PD_ROOT) && cat rtl/common/asap7/asap7.f rtl/pd_top.f $$(sed -n 's/^-f //p' rtl/pd_top.f))
export VERILOG_FILES = $(addprefix $(PD_ROOT)/,$(filter %.v,$(PD_F_LINES)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(PD_ROOT)/,$(sort $(patsubst +incdir+%,%,$(filter +incdir+%,$(PD_F_LINES)))))
export VERILOG_DEFINES = $(patsubst +define+%,-D %,$(filter +define+%,$(PD_F_LINES))) \
	$(if $(filter $(DESIGN_NAME),$(PD_REDUCED_UNITS)),-D PD_REDUCED) $(PD_EXTRA_DEFINES)
export SDC_FILE = $(PD_SYN_DIR)/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

# RAM macros the wrappers can tile
PD_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_128x64 \
	fakeram7_256x32 fakeram7_256x34 fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 \
	fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(PD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow corner for synthesis, both corners timed, repaired and reported
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold slack on the wires extracted after routing comes out up to about 30 ps
# below the estimate that repair works from, so hold is repaired with that
# margin. Clock buffers go at most 30 um apart, or the leaves in the channels
# between RAM macros end long unbuffered wires and their skew defeats repair.
# The write data of the reverse table copy in pd_map comes from the ports with
# no register between and came out 35 ps below its estimate, so that unit is
# repaired with a margin of 50 ps.
PD_HOLD_SLACK_MARGIN_pd_map = 50
export HOLD_SLACK_MARGIN ?= $(or $(PD_HOLD_SLACK_MARGIN_$(DESIGN_NAME)),30)
export CTS_BUF_DISTANCE ?= 30

# A unit may take its own floorplan, keyed by its design name, as
# PD_CORE_UTILIZATION_<unit> or as PD_DIE_AREA_<unit> with PD_CORE_AREA_<unit>.
# The router's time and memory follow the die area more than the cell count,
# so a macro-heavy unit gains most from a denser core.
PD_UTIL_DEFAULT = 40

# Detailed routing of pd_qos at 40% outgrew the machine's memory. At 60% global
# placement raises its target density above PLACE_DENSITY by itself (0.68).
PD_CORE_UTILIZATION_pd_qos ?= 60
# pd_dec_rev takes every decoder setting of every host, 1,365 ports on a small
# unit, so its die is sized for the pins.
PD_CORE_UTILIZATION_pd_dec_rev ?= 20
ifneq ($(PD_DIE_AREA_$(DESIGN_NAME)),)
export DIE_AREA = $(PD_DIE_AREA_$(DESIGN_NAME))
export CORE_AREA = $(PD_CORE_AREA_$(DESIGN_NAME))
else
export CORE_UTILIZATION ?= $(or $(PD_CORE_UTILIZATION_$(DESIGN_NAME)),$(PD_UTIL_DEFAULT))
endif
export PLACE_DENSITY ?= 0.55

# Detailed placement of pd_qos leaves one flop beside a macro unplaced within
# the default search window, so that unit searches twice as far.
PD_DETAIL_PLACEMENT_ARGS_pd_qos = -max_displacement {1000 200}
ifneq ($(PD_DETAIL_PLACEMENT_ARGS_$(DESIGN_NAME)),)
export DETAIL_PLACEMENT_ARGS = $(PD_DETAIL_PLACEMENT_ARGS_$(DESIGN_NAME))
endif
# The eight RAM macros of pd_map stand in one row. With the default halo the
# channels between them hold no placement site, and a clock buffer that clock
# tree synthesis puts there cannot be legalized, so that unit spaces its macros
# twice as far apart as it blocks around them.
PD_MACRO_PLACE_HALO_pd_map = 4 2
PD_MACRO_BLOCKAGE_HALO_pd_map = 2
# Every pin of a fakeregfile macro is on its left edge, and the platform cuts
# the rows 2 um around each macro. With the default halo two facing macros of
# pd_rsp or pd_wds leave no row between them, yet hold repair puts a buffer or
# two on each write-data pin, because that data comes from the unit's ports.
# These units space their macros at least 8 um apart, which leaves 4 um of rows
# beside every pin edge, and take a core large enough for the macro placer to
# tile.
PD_MACRO_PLACE_HALO_pd_rsp = 4 2
PD_MACRO_PLACE_HALO_pd_wds = 6 2
PD_CORE_UTILIZATION_pd_rsp ?= 30
PD_CORE_UTILIZATION_pd_wds ?= 20

# Every one of the 2,304 macro write-data pins of pd_wds is driven from a
# port, and the macro clock arrives up to about 120 ps after the register clock
# that the port delays are taken from, so its hold repair needs more buffers
# than the tool inserts by default.
PD_MAX_BUFFER_PERCENT_pd_wds = 60
ifneq ($(PD_MAX_BUFFER_PERCENT_$(DESIGN_NAME)),)
export PD_MAX_BUFFER_PERCENT = $(PD_MAX_BUFFER_PERCENT_$(DESIGN_NAME))
export PRE_CTS_TCL = $(PD_SYN_DIR)/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PD_SYN_DIR)/hold_repair.tcl
endif
export MACRO_PLACE_HALO = $(or $(PD_MACRO_PLACE_HALO_$(DESIGN_NAME)),2 2)
ifneq ($(PD_MACRO_BLOCKAGE_HALO_$(DESIGN_NAME)),)
export MACRO_BLOCKAGE_HALO = $(PD_MACRO_BLOCKAGE_HALO_$(DESIGN_NAME))
endif
export POST_FINAL_REPORT_TCL = $(PD_SYN_DIR)/corners.tcl
