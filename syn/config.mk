# Serchio-HNF on ASAP7 (OpenROAD-flow-scripts variables)
# SHN_SIZE=full gives the full-size arrays for synthesis; the layout uses the reduced ones.
SHN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SHN_FILELIST ?= $(SHN_ROOT)/rtl/shn_hnf.f
SHN_SIZE ?= small

export PLATFORM = asap7
export DESIGN_NAME = shn_hnf_top
export DESIGN_NICKNAME = shn_hnf

# Sources, taken from the file list (paths from the repository root)
export VERILOG_FILES = $(addprefix $(SHN_ROOT)/,$(filter %.sv %.v,$(shell sed -e 's@//.*@@' $(SHN_FILELIST))))
export VERILOG_INCLUDE_DIRS = $(SHN_ROOT)/rtl
export VERILOG_DEFINES = -DSHN_ASAP7_CELLS $(if $(filter small,$(SHN_SIZE)),-DSHN_SMALL_ARRAYS)
export SYNTH_HDL_FRONTEND = slang

# Hierarchy
# Every module that the top instantiates keeps its ports through synthesis and layout, so that
# the equivalence check can prove the routed block one unit at a time.
export SYNTH_HIERARCHICAL = 1
export SYNTH_OPT_HIER = 0
export SYNTH_KEEP_MODULES := $(shell python3 $(SHN_ROOT)/syn/units.py --keep $(SHN_ROOT)/rtl/shn_hnf_top.sv)
export OPENROAD_HIERARCHICAL = 1

# Constraints and hooks
export SDC_FILE = $(SHN_ROOT)/syn/shn_hnf.sdc
export PRE_CTS_TCL = $(SHN_ROOT)/syn/time_resets.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SHN_ROOT)/syn/corner_modes.tcl
export PRE_DETAIL_ROUTE_TCL = $(SHN_ROOT)/syn/corner_modes.tcl
export PRE_FINAL_REPORT_TCL = $(SHN_ROOT)/syn/corner_modes.tcl
export POST_FINAL_REPORT_TCL = $(SHN_ROOT)/syn/final_figures.tcl

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros behind the wrappers
SHN_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(SHN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SHN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# The snoop engine keeps 4,160 bits of per-tracker snoop state in flops, just over the flow's
# limit for arrays. Arrays behind the RAM wrappers are macros from 4,097 bits, so the limit is
# raised for flops alone.
export SYNTH_MEMORY_MAX_BITS = 8192

# Floorplan
# A 5 um halo keeps channels between the macros for the wires that cross them. With 2 um,
# global routing ran short of tracks between the data array's 32 RAMs.
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 5 5

# Timing repair
# Hold is repaired to 30 ps above zero, because the last repair comes before detailed placement
# and detailed routing. Those steps took up to 18.7 ps of hold slack from input ports at WC,
# where a 10 ps margin left misses.
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 30
