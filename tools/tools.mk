SIM        := poppy sim
SIM_FLAGS  :=

# Random start state of one module and its children: $(call SIM_RANDOM_STATE,SEED,MODULE)
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module $(2)

ELAB       := gatesyn lint
ELAB_FLAGS := --rules chip --no-latches --blackbox elk_clock_gate --threads 4

SYNTH      := gatesyn
ROUTER     := laypnr
EQUIV      := eqcheck

# Synthesis and layout of whole builds, and sign-off of their netlists
include tools/pnr.mk
include tools/signoff.mk
