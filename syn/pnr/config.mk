# Layout of one unit of the core on ASAP7, UNIT given on the command line

LOD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

ifeq ($(strip $(UNIT)),)
  $(error UNIT is not set)
endif

export PLATFORM = asap7
export DESIGN_NAME = lod_$(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# Netlist from synthesis, constraints shared with it
export SYNTH_NETLIST_FILES ?= $(LOD_ROOT)/build/syn/$(UNIT)/lod_$(UNIT).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(LOD_ROOT)/syn/lod_unit.sdc

# SRAM macros
LOD_MACROS = fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach macro,$(LOD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LOD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Setup at the slow corner, hold at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Pins on every track of two layers each way, because the wide units have
# far more port bits than the die edge holds at the stock pitch
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold is repaired to 25 ps, so that routing and extraction, which moved it
# by up to 20 ps in the load/store unit, leave it positive
export HOLD_SLACK_MARGIN ?= 25
export SETUP_SLACK_MARGIN ?= 0

# Reset recovery is left out until the reset net is buffered
export PRE_FLOORPLAN_TCL = $(LOD_ROOT)/syn/pnr/reset_untimed.tcl
export PRE_CTS_TCL = $(LOD_ROOT)/syn/pnr/reset_timed.tcl
export POST_CTS_TCL = $(LOD_ROOT)/syn/pnr/hold_repair.tcl

# Per-corner figures for the summary
export POST_FINAL_REPORT_TCL = $(LOD_ROOT)/syn/pnr/corner_report.tcl
