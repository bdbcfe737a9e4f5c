OUT       ?= build/coverage
SEED      ?= 1
UNITS     ?=
TOP_TESTS ?=

# Lint and style warnings belong to the lint target, so they do not stop the build. Each model
# runs on one thread because the runs go in parallel, and every run starts from random register
# and memory contents drawn from the seed.
VFLAGS := --main --exe --timing --coverage-line --coverage-user --assert -O3 -Wno-fatal -Wno-lint \
  -Wno-style --x-initial unique --x-assign unique

# Lines left out of line coverage, each with its reason
VFLAGS += dv/coverage.vlt
RUNFLAGS := +verilator+error+limit+1000000 +verilator+seed+$(SEED) +verilator+rand+reset+2

# The generated C++ is cut into small files and functions, so that the compiles of the top level
# share the job slots with those of the units and no compiler process grows past a few hundred MB.
# Each model runs once per test, so the code that runs once is compiled without optimization and
# the rest at -O1.
VFLAGS += --output-split 4000 --output-split-cfuncs 400
OPT_FLAGS := OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0

MODELS := top $(UNITS)
RUNS   := $(addprefix top-,$(TOP_TESTS)) $(addprefix unit-,$(UNITS))

list_of = $(if $(filter top,$(1)),dv/tb/tb_large.f,dv/unit/$(1)/tb_large.f)
top_of  = $(if $(filter top,$(1)),tb_elk,tb_$(1))

.PHONY: all
all: $(addprefix $(OUT)/,$(addsuffix .dat,$(RUNS)))

# VERILATION
$(OUT)/obj_%/verilated:
	@rm -rf $(@D)
	@verilator $(VFLAGS) -f $(call list_of,$*) --top-module $(call top_of,$*) -Mdir $(@D) \
	  -o V$(call top_of,$*) >$(OUT)/run/verilate_$*.log 2>&1
	@touch $@

# COMPILE
# The sub-make takes its job slots from this make's, so every compile on the machine counts
# against one limit.
$(OUT)/obj_%/built: $(OUT)/obj_%/verilated
	+@$(MAKE) --no-print-directory -C $(@D) -f V$(call top_of,$*).mk $(OPT_FLAGS) \
	  >$(OUT)/run/build_$*.log 2>&1
	@touch $@

# RUNS
# A failing test still leaves its coverage, and coverage.sh reports it.
$(OUT)/top-%.dat: $(OUT)/obj_top/built
	@mkdir -p $(OUT)/run/top-$*
	-@$(OUT)/obj_top/Vtb_elk $(RUNFLAGS) +verilator+coverage+file+$@ +test=$* +outdir=$(OUT)/run/top-$* \
	  >$(OUT)/run/top-$*.log 2>&1

$(OUT)/unit-%.dat: $(OUT)/obj_%/built
	-@$(OUT)/obj_$*/Vtb_$* $(RUNFLAGS) +verilator+coverage+file+$@ >$(OUT)/run/unit-$*.log 2>&1

.SECONDARY:
