# SETTINGS
FLOW_HOME     ?= $(error FLOW_HOME must name the flow folder of OpenROAD-flow-scripts)
SYNTH_SCRIPT  := tools/synth.tcl
SYNTH_THREADS ?= 2
PNR_CORES     ?= 6

# SYNTHESIS
# usage: $(SYNTH_RUN) FILE_LIST OUT_DIR TOP THREADS
SYNTH_RUN = $(SYNTH) $(SYNTH_SCRIPT)

# Cells by module and the failing endpoints of one run, and one line for each unit's own run
# usage: $(SYNTH_SUMMARY) OUT_DIR
#        $(SYNTH_UNIT_TABLE) DIR UNIT..
SYNTH_SUMMARY    = tclsh tools/synth_summary.tcl
SYNTH_UNIT_TABLE = tclsh tools/synth_summary.tcl -units

# LAYOUT
# The stock OpenROAD flow, with the router's binary in place of openroad. The flow takes our netlist
# as it stands (SYNTH_NETLIST_FILES) and skips its own synthesis. A hook at the start of the floorplan
# (PRE_FLOORPLAN_TCL) sets what the flow has no variable for, and every step reads its wire values
# from pnr_parasitics.tcl (LAYER_PARASITICS_FILE).
ROUTER_EXE := $(shell command -v $(ROUTER))
PNR_DIR     = $(BUILD_DIR)/pnr
PNR_WORK    = $(CURDIR)/$(PNR_DIR)/flow
PNR_RESULTS = $(PNR_WORK)/results/asap7/elk_vpu_small/base

PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(PNR_WORK) \
  OPENROAD_EXE=$(ROUTER_EXE) \
  SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_DIR)/synth/elk_vpu.v \
  NUM_CORES=$(PNR_CORES) \
  PRE_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_setup.tcl \
  LAYER_PARASITICS_FILE=$(CURDIR)/tools/pnr_parasitics.tcl

# Later calls leave the copied netlist alone, else every stage runs again.
PNR_KEEP_SYNTH = -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

# Prints routed nets, router DRC and slack per corner, and fails if any check fails.
PNR_REPORT = $(PNR_FLOW) $(PNR_KEEP_SYNTH) RUN_SCRIPT=$(CURDIR)/syn/report.tcl run
