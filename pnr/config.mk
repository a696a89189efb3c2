# Layout of one unit, the module PNR_TOP built as PNR_UNIT, from its synthesized netlist PNR_NETLIST.
PNR_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
PNR_TOP ?= $(PNR_UNIT)
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_DIR)constraints.sdc

# CORNERS
# The macros come with one corner only, so both corners read it.
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(addprefix $(PLATFORM_DIR)/lef/, \
  fakeram7_256x256.lef fakeram_256x64.lef fakeregfile_64x64.lef)
export ADDITIONAL_LIBS = $(addprefix $(PLATFORM_DIR)/lib/NLDM/, \
  fakeram7_256x256.lib fakeram_256x64.lib fakeregfile_64x64.lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fakeram.*|fakeregfile.*

# FLOORPLAN
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 5 5

# PINS
# Some units carry over 20,000 ports, so pins take every track on two layers
# each way, and the LLR unit gets a die sized by its ports. Its 35,140 ports
# need a perimeter of about 970 um, which 16% gives with some room.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
ifeq ($(PNR_UNIT),hsd_llr)
export CORE_UTILIZATION = 16
endif

# The reset synchronizer is two flops, and a die sized by utilization would
# be too small for the power grid, so its die is given.
ifeq ($(PNR_UNIT),hsd_reset_sync)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 20 20
export CORE_AREA = 2 2 18 18
endif

# REPAIR
# The engine's input paths carry long hold chains, because every register
# that captures a port waits for the tree's latency, and detailed routing
# took 40 ps more from them than global routing foresaw. Its timing
# repairs therefore aim for 40 ps of setup slack.
ifeq ($(PNR_UNIT),hsd_engine)
export SETUP_SLACK_MARGIN = 40
endif

# HOOKS
export PRE_CTS_TCL = $(PNR_DIR)time_reset.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)corner_report.tcl
