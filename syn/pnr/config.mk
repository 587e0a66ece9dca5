# Layout of olv_dba on ASAP7, whole block, from the synthesized netlist of either build

PNR_CONFIG_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME     = olv_dba
export DESIGN_NICKNAME = olv_dba
export PLATFORM        = asap7

# The netlist comes from the project's own synthesis, so VERILOG_FILES only names it
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(PNR_CONFIG_DIR)/../olv_dba.sdc

# SRAM macros
MACRO_NAMES = fakeram7_256x32 fakeram7_256x34 fakeram_256x128 fakeram_256x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(LIB_DIR)/$(macro).lib)

# Slow and fast corners
#
# The macros have one Liberty view (0.7 V, 25 C), so the same file stands in at both corners.
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
#
# The 33 macros of the sr build take about 21,600 um2 against 4,000 um2 of standard cells (co has
# 49). We leave the rest of the core for the channels between macros, whose pins all sit on the
# left edge on M4.
export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# Macro halos
#
# A 4 um channel beside each macro is enough for the M4 pin escapes and the buffers in front of
# the pins, where the platform's 10 um would spread the macros across the whole core.
export MACRO_PLACE_HALO  = 4 4
export MACRO_ROWS_HALO_X = 2
export MACRO_ROWS_HALO_Y = 2

# Power grid and pins
export PDN_TCL         = $(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl
export IO_CONSTRAINTS  = $(PNR_CONFIG_DIR)/io.tcl

# Timing repair
#
# Hold is repaired to 10 ps rather than 0, because the detailed route's detours take a few
# picoseconds off the fast corner's hold slack.
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 10
