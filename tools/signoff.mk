# NETLIST SIGN-OFF OF THE SMALL BUILD
# Equivalence with eqcheck, and the routed or synthesized netlist in Poppy with the platform's
# cell models and our own macro models, timing checks off.
SIGNOFF_DIR   = $(BUILD_DIR)/signoff
SYNTH_NETLIST = $(PNR_DIR)/synth/elk_vpu.v
ROUTED_NETLIST = $(PNR_RESULTS)/6_final.v
CELL_MODELS   = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v))
MACRO_MODELS  = $(sort $(wildcard syn/gatesim/fake*.sv))

# usage: $(EQUIV_RUN) FILE_LIST NETLIST STAGES_DIR OUT_DIR
EQUIV_RUN = tools/equiv.sh

# usage: $(GATESIM_RUN) NAME NETLIST SIMULATOR_ARGS..
GATESIM_RUN = tools/gatesim.sh $(SIGNOFF_DIR)
GATESIM_FLAGS = -nospecify $(CELL_MODELS) $(MACRO_MODELS)
