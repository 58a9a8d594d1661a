# Layout for ASAP7 of the top or of one unit (PNR_TOP) of a build (PNR_BUILD).
# make pnr gives both and the synthesized netlist (SYNTH_NETLIST_FILES).
PNR_TOP ?= ihn_top
export PLATFORM    = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)_$(PNR_BUILD)

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export SDC_FILE = $(SYN_DIR)ihn_top_layout.sdc

# REGISTER-FILE MACROS
# The platform gives the register files one timing model, which is used at
# both corners.
PNR_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
# Setup is closed at the slow corner and hold at the fast one.
export CORNER  = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# The macros take about 40 % of the synthesized area.
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# HOLD
# Hold is repaired once, after clock tree synthesis, on placement estimates of
# the wires, because the repair after global routing is left out (see RUN
# TIME). The margin covers what the routed wires and clock tree then take away.
export HOLD_SLACK_MARGIN = 15

# RESETS
# Asynchronous pins are timed from clock tree synthesis on, once placement has
# buffered the reset tree.
export PRE_CTS_TCL = $(SYN_DIR)layout_time_resets.tcl

# PINS
# The crossbar is bound by its pins (6,906), not by its cells. At every
# second track of M4 and M5 the die that its cells need has about 4,150 pin
# positions, so its pins take every track.
ifeq ($(PNR_TOP),ihn_xbar)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# HOLD REPAIR
# A unit's own clock tree reaches its flops well before the insertion delay
# that the ports are timed with, so every output driven straight from a flop
# needs buffers at the fast corner. In a small unit with many such outputs
# (ihn_decide) that is more than the fifth of the instances at which the
# flow's repair stops, so a second repair with a larger allowance follows it.
export POST_CTS_TCL = $(SYN_DIR)layout_hold_repair.tcl

# REPORTS
export POST_FINAL_REPORT_TCL = $(SYN_DIR)layout_summary.tcl

# RUN TIME
# Timing repair is bounded to the worst 10 % of failing endpoints, and the
# incremental repair in global routing is left out, because it stalls the
# router where a unit misses the clock by far.
export TNS_END_PERCENT         = 10
export SKIP_LAST_GASP          = 1
export SKIP_INCREMENTAL_REPAIR = 1
