# DESIGN
ELK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM    = asap7
export DESIGN_NAME = elk_vpu
export DESIGN_NICKNAME = elk_vpu_small

# The netlist comes from our own synthesis run, which reads rtl/elk_vpu_small.f.
export SYNTH_NETLIST_FILES ?= $(ELK_ROOT)/build/pnr/synth/elk_vpu.v
export VERILOG_FILES        = $(SYNTH_NETLIST_FILES)
export SDC_FILE             = $(ELK_ROOT)/syn/elk_vpu.sdc

# MACROS
# Register files and buffers over 4,096 bits sit on the platform's memory macros.
ELK_MACROS = fakeregfile_64x64 fakeregfile_128x64 fakeram7_256x256

export ADDITIONAL_LEFS = $(foreach m,$(ELK_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ELK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# Setup and hold are signed off at both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# 45% gives a die of 618 um square, with room for the hold buffers. The margin holds the
# power ring, and the placement density spreads the MAC lanes enough for the repair steps.
export CORE_UTILIZATION  ?= 45
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60

# Global placement without its routability and timing modes. Their congestion estimate and
# trial repairs took the placer past 10 GB on the machine that the layout shares, where it was
# stopped for lack of memory three times. Congestion in those runs was moderate (top 1% of the
# routing estimate at 0.98 of the target), and the repair steps after placement still time it.
export GPL_ROUTABILITY_DRIVEN = 0
export GPL_TIMING_DRIVEN      = 0

# MACRO PLACEMENT
# Every signal pin of a register-file macro sits on M4 along one long edge, 210 pins in 32 um.
# The script stacks the macros in one column on the left edge with those pins toward the core
# and a hard blockage in front of them. Macros packed side by side, with pins facing the next
# macro, left hundreds of router violations in the channel between them.
export MACRO_PLACEMENT_TCL = $(ELK_ROOT)/syn/macro_place.tcl

# Space between the macros of the column (um)
export ELK_MACRO_SPACING = 12

# Rows, and so standard cells, stop 12 um in front of the pins, where the router fans them out
# on M4 and M5, and 2 um above and below each macro (um). The script puts a hard blockage over
# the same area.
export MACRO_ROWS_HALO_X = 12
export MACRO_ROWS_HALO_Y = 2

# The automatic macro placer keeps this halo (um), but finds every macro placed by the script
export MACRO_PLACE_HALO = 10 10

# PORTS
# The left edge holds the macro column, so no port is placed there.
export PLACE_PINS_ARGS = -exclude left:*

# HIERARCHY
# The netlist keeps the units and lanes as modules, and the layout keeps their ports.
export OPENROAD_HIERARCHICAL = 1

# HOLD
# Hold repair before detailed routing aims 10 ps past the requirement, because routed wires and
# extraction took up to 6 ps from paths that it had left just met. The margin holds only while
# the estimates follow the extraction rules (tools/pnr.mk). On the layer values alone the
# fast-corner tree came out late by more than the margin, and outputs, timed against the fixed
# latency of port_clk, failed after extraction.
export HOLD_SLACK_MARGIN = 10

# Timing of the reset recovery starts at clock tree synthesis, once the reset net is buffered.
export PRE_CTS_TCL = $(ELK_ROOT)/syn/time_resets.tcl
