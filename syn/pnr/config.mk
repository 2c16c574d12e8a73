# Layout of one unit on ASAP7

PNR_DIR := $(abspath $(dir $(DESIGN_CONFIG)))

# Design and inputs
export PLATFORM = asap7
export DESIGN_NAME ?= $(PNR_TOP)
export DESIGN_NICKNAME ?= $(PNR_NAME)
export SYNTH_NETLIST_FILES = $(WORK_HOME)/netlist/$(DESIGN_NAME).v
export SDC_FILE = $(PNR_DIR)/../csl_lsu.sdc

# SRAM macros in both corners
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export GDS_ALLOW_EMPTY = fake.*
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement. Several units have more port bits than cells
# (the L2 port, the MSHRs and the atomics carry whole lines), so pins take
# every track of two layer pairs.
export CORE_UTILIZATION ?= 30
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Hold is repaired with a margin, so that hold slack stays positive once
# the extracted parasitics of the detailed route replace the estimates
export HOLD_SLACK_MARGIN ?= 10

# Repair the bank for 50 ps of setup slack. Its input paths into the
# write-buffer credit and the slot arbiter carry hundreds of picoseconds of
# hold buffers against the 20 ps minimum input delay, and the detailed route
# takes tens of picoseconds more on them than the global route's estimate.
ifeq ($(DESIGN_NAME),csl_dbank)
export SETUP_SLACK_MARGIN ?= 50
endif

# Hooks
export PRE_CTS_TCL = $(PNR_DIR)/time_reset.tcl
export POST_CTS_TCL = $(PNR_DIR)/repair_hold.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff.tcl

export NUM_CORES ?= 4
