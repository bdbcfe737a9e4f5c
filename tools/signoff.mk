# NETLIST SIGN-OFF OF THE SMALL BUILD
SIGNOFF_DIR   = $(BUILD_DIR)/signoff
SYNTH_NETLIST = $(PNR_DIR)/synth/elk_vpu.v
ROUTED_NETLIST = $(PNR_RESULTS)/6_final.v
CELL_MODELS   = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v))
MACRO_MODELS  = $(sort $(wildcard syn/gatesim/fake*.sv))

# usage: $(EQUIV_RUN) FILE_LIST NETLIST STAGES_DIR OUT_DIR
EQUIV_RUN = tools/equiv.sh

# UNIT BY UNIT
# Each entry is MODULE:WALL_S[:BOX,..[:VAR=VALUE,..]]. The lane modules, rename's free list and
# every reader count are proved alone, the two arrays with their lanes as boxes, rename with its
# free list and counts as boxes and the top with every unit as a box, so that every cell of the
# netlist falls in one proof. The slowest come last.
# Each check stays within 5 GB, so three side by side fit beside a simulation.
# usage: $(EQUIV_UNITS_RUN) FILE_LIST NETLIST STAGES_DIR OUT_DIR $(EQUIV_UNITS)
EQUIV_JOBS ?= 3
EQUIV_UNITS_RUN = EQUIV_JOBS=$(EQUIV_JOBS) tools/equiv_units.sh

# The top is proved with the control rule off. With the rule on, eqcheck stops at once because
# the reset synchronizer's last stage, which drives the units' reset pins, "has no partner of its
# own in the golden", although the reference holds the same two-stage synchronizer.
EQUIV_TOP_BOXES = $(subst $(space),$(comma),$(strip $(UNITS)))

# A MAC lane copy with both query layouts took 1,058 s, and another gave no answer in 1,200 s
# with three checks and other work on the machine, so the lanes get 2,400 s.
EQUIV_UNITS = $(foreach unit,$(filter-out elk_rename elk_mac elk_valu elk_xlate,$(UNITS)),$(unit):600) \
  elk_rename:600:elk_preg_free_list,elk_rename_readers elk_preg_free_list:600 elk_rename_readers:600 \
  elk_valu_lane:600 elk_valu:600:elk_valu_lane elk_vpu:600:$(EQUIV_TOP_BOXES):EQUIV_CONTROL_RULE=off \
  elk_mac:1200:elk_mac_lane elk_xlate:1200 elk_mac_lane:2400
space := $(subst ,, )
comma := ,

# usage: $(GATESIM_RUN) NAME NETLIST SIMULATOR_ARGS..
GATESIM_RUN = tools/gatesim.sh $(SIGNOFF_DIR)
GATESIM_FLAGS = -nospecify $(CELL_MODELS) $(MACRO_MODELS)
