# Layout of olv_usrx on ASAP7, whole block, from the synthesized netlist

USRX_CONFIG_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME     = olv_usrx
export DESIGN_NICKNAME = olv_usrx
export PLATFORM        = asap7

# The netlist comes from the project's own synthesis, so VERILOG_FILES only names it
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(USRX_CONFIG_DIR)/olv_usrx.sdc

# SRAM macros: the delay buffer's two register files and the per-ONU counter RAM
MACRO_NAMES = fakeregfile_128x64 fakeram_256x128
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
# About 15,600 um2 of standard cells against 2,000 um2 of macros, so the core is sized by the
# cells alone.
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# Macro halos, and macros moved onto the routing tracks after placement
export MACRO_PLACE_HALO     = 4 4
export MACRO_ROWS_HALO_X    = 2
export MACRO_ROWS_HALO_Y    = 2
export POST_MACRO_PLACE_TCL = $(USRX_CONFIG_DIR)/macro_snap.tcl

# Detailed route seed. With the default seed the router left 12 spacing violations at one
# register file's pins once the codeword-record FIFO had grown to 64 entries; seed 2 routes clean.
export OR_SEED = 2

# Power grid and pins
export PDN_TCL        = $(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl
export IO_CONSTRAINTS = $(USRX_CONFIG_DIR)/io.tcl

# Timing repair
#
# Hold is repaired to 10 ps rather than 0, because the detailed route's detours take a few
# picoseconds off the fast corner's hold slack.
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 10
