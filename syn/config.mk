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
export CORE_UTILIZATION  ?= 45
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60

# Every pin of the register file macros sits on M4 along one short edge, some 210 pins in 34 um.
# The halo leaves room to fan them out and keeps standard cells off that edge
# (MACRO_BLOCKAGE_HALO).
export MACRO_PLACE_HALO ?= 10 10

# Timing of the reset recovery starts at clock tree synthesis, once the reset net is buffered.
export PRE_CTS_TCL = $(ELK_ROOT)/syn/time_resets.tcl
