# Layout of Serchio-HNF on ASAP7 (OpenROAD-flow-scripts variables)
# SHN_SIZE=full gives the full-size arrays for synthesis; the layout uses the reduced ones.
SHN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SHN_FILELIST ?= $(SHN_ROOT)/rtl/shn_hnf.f
SHN_SIZE ?= small

export PLATFORM = asap7
export DESIGN_NAME = shn_hnf_top
export DESIGN_NICKNAME = shn_hnf

# One unit of the netlist alone: SHN_UNIT is its hierarchy path below the top (u_sf,
# u_poc/g_trk[0].u_entry) and SHN_UNIT_MODULE its module in the netlist
ifneq ($(SHN_UNIT),)
export DESIGN_NAME = $(SHN_UNIT_MODULE)
export FLOW_VARIANT := $(shell echo '$(SHN_UNIT)' | sed -e 's/[^A-Za-z0-9]\+/_/g' -e 's/^_//' -e 's/_$$//')
endif

# Sources, taken from the file list (paths from the repository root)
export VERILOG_FILES = $(addprefix $(SHN_ROOT)/,$(filter %.sv %.v,$(shell sed -e 's@//.*@@' $(SHN_FILELIST))))
export VERILOG_INCLUDE_DIRS = $(SHN_ROOT)/rtl
export VERILOG_DEFINES = -DSHN_ASAP7_CELLS $(if $(filter small,$(SHN_SIZE)),-DSHN_SMALL_ARRAYS)
export SYNTH_HDL_FRONTEND = slang
# Each unit of the top keeps its ports, so that it can be laid out and proved alone
export SYNTH_HIERARCHICAL = 1
export SYNTH_OPT_HIER = 0
export SYNTH_KEEP_MODULES := $(shell python3 $(SHN_ROOT)/syn/units.py --keep $(SHN_ROOT)/rtl/shn_hnf_top.sv)
export SDC_FILE = $(SHN_ROOT)/syn/shn_hnf.sdc
export SHN_BUDGETS = $(SHN_ROOT)/syn/unit_budgets.txt
export SHN_PORT_BUDGETS = $(SHN_ROOT)/syn/port_budgets.tcl
export PRE_CTS_TCL = $(SHN_ROOT)/syn/time_resets.tcl
export POST_CTS_TCL = $(SHN_ROOT)/syn/hold_repair.tcl
# hold_repair.tcl repairs timing once it has set the port delays from a register's clock
export SKIP_CTS_REPAIR_TIMING = 1
export POST_FINAL_REPORT_TCL = $(SHN_ROOT)/syn/unit_figures.tcl

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros behind the wrappers
SHN_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(SHN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SHN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# The snoop engine keeps 4,160 bits of per-tracker snoop state in flops, just over the flow's
# limit for arrays. Arrays behind the RAM wrappers are macros from 4,097 bits, so the limit is
# raised for flops alone.
export SYNTH_MEMORY_MAX_BITS = 8192
# A 5 um halo keeps channels between the macros for the wires that cross them. With 2 um the
# data array's 32 RAMs left one channel about 3% short of tracks and global routing failed.
export MACRO_PLACE_HALO = 5 5
export GDS_ALLOW_EMPTY = fake.*

# Floorplan. A unit takes 40% utilization, a core of 10 um at least, and a margin wide
# enough for its pins, which on small units with wide ports need more edge than the core has.
export CORE_UTILIZATION = 40
ifneq ($(SHN_UNIT),)
SHN_FLOORPLAN := $(shell python3 $(SHN_ROOT)/syn/units.py $(SYNTH_NETLIST_FILES) --floorplan $(SHN_UNIT_MODULE) 40)
export CORE_UTILIZATION = $(word 1,$(SHN_FLOORPLAN))
export CORE_MARGIN = $(word 2,$(SHN_FLOORPLAN))
endif
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100
# Hold repair works to 10 ps above zero, here and in hold_repair.tcl. Repaired to zero, the
# configuration registers missed hold at BC by 1.4 ps after routing, on a path inside the unit.
export HOLD_SLACK_MARGIN = 10
