BUILD_DIR ?= build
PYTHON    ?= python3
SEED      ?= 1
JOBS      ?= $(shell nproc)

include tools/tools.mk

BUILDS       := large small
LINT_WAIVERS := rtl/lint.vlt
KNOWN        := dv/known_failures.txt

# Results and logs of the tests, shared with dv/run_test.sh and dv/summarize.sh
export TEST_DIR := $(BUILD_DIR)/test

# UNIT TESTS
# Each is dv/unit/<unit>/tb_<build>.f with testbench top tb_<unit>.
UNIT_LISTS := $(sort $(wildcard dv/unit/*/tb_large.f dv/unit/*/tb_small.f))
UNIT_TESTS := $(foreach f,$(UNIT_LISTS),unit-$(word 3,$(subst /, ,$(f)))-$(patsubst tb_%.f,%,$(notdir $(f))))

# TOP-LEVEL TESTS
# top-<build>-<test>; attn_perf is the read-bandwidth target run, which is set for the large build,
# and attn_perf250 the same run at a fixed read latency of 250 cycles.
TOP_NAMES := formats smoke attn_bf16_1ctx attn_4ctx reset traps corner review_order review_flush qchannel \
  qos_top counters power_wake power_regs rand1 rand2 rand3 scatter_during_walk flush_frees_registers \
  commit_and_flush_same_cycle qos_table rand_pressure streams_first_group streams_no_wait streams_blocked_class streams_flush_qk \
  streams_flush_drain rob_full store_strict flush_every_tag fault_mid_gather large_tables \
  room_bound room_at_cap room_bus_error rows_pv rows_lane r22_committed_write_pending \
  r23_squash_read_source r24_trap_after_committed_alu r25_qchannel_committed_work \
  r27_bus_error_restart rand_release qscatter_int8 qscatter_fp8 qscatter_flush qscatter_sat qscatter_ring mixed_formats \
  qload_formats two_ring_order flush_store_read claim_fork claim_race claim_traps claim_errors \
  claim_flush_older claim_reset claim_qchannel claim_regs tree_mask tree_attn
TOP_TESTS := $(foreach b,$(BUILDS),$(foreach t,$(TOP_NAMES),top-$(b)-$(t))) top-large-attn_perf \
  top-large-attn_perf250 top-small-room_blocked_class

# NUMERIC CHECKS AGAINST NUMPY, on what the top-level tests wrote
PY_TESTS := py-formats py-attn py-quant py-qattn py-tree

# FORMAL PROPERTIES RUN IN THE SIMULATOR
FV_TESTS := fv-qos fv-gather

ALL_TESTS := $(UNIT_TESTS) $(TOP_TESTS) $(PY_TESTS) $(FV_TESTS)

# Started first, so that none of them is left running alone at the end
LONG_TESTS := top-large-attn_perf top-large-attn_perf250 top-large-rand2 top-large-rand3 top-large-rand1 \
  top-large-commit_and_flush_same_cycle top-large-rand_pressure top-large-large_tables top-large-corner \
  top-large-qos_top top-small-corner top-large-counters top-small-large_tables top-large-streams_flush_qk \
  top-large-mixed_formats top-small-mixed_formats

.PHONY: lint test elab formal mutants coverage model synth pnr pnr-report clean \
  signoff signoff-equiv signoff-smoke signoff-reset signoff-equiv-synth signoff-smoke-synth \
  signoff-reset-synth signoff-equiv-units signoff-equiv-units-synth

# LINT
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall $(LINT_WAIVERS) -f rtl/elk_vpu_$*.f --top-module elk_vpu
	slang -q -Werror -f rtl/elk_vpu_$*.f --top elk_vpu

# TESTS
test:
	@rm -rf $(TEST_DIR)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(LONG_TESTS) $(filter-out $(LONG_TESTS),$(ALL_TESTS)); true
	@dv/summarize.sh $(KNOWN) $(ALL_TESTS)

unit-%:
	@dv/run_test.sh $@ $(SIM) $(SIM_FLAGS) -f dv/unit/$(word 1,$(subst -, ,$*))/tb_$(word 2,$(subst -, ,$*)).f \
	  --top tb_$(word 1,$(subst -, ,$*)) --seed $(SEED)

top-%:
	@mkdir -p $(TEST_DIR)/$@
	@dv/run_test.sh $@ $(SIM) $(SIM_FLAGS) $(call SIM_RANDOM_STATE,$(SEED),elk_vpu) \
	  -f dv/tb/tb_$(word 1,$(subst -, ,$*)).f --top tb_elk --seed $(SEED) +test=$(word 2,$(subst -, ,$*)) +outdir=$(TEST_DIR)/$@

py-formats: top-large-formats
	@dv/run_test.sh $@ $(PYTHON) dv/py/check_formats.py $(TEST_DIR)/top-large-formats

py-quant: top-large-formats
	@dv/run_test.sh $@ $(PYTHON) dv/py/check_quant.py $(TEST_DIR)/top-large-formats dv/tests/cases/quant_special.txt

py-qattn: $(filter %qscatter_int8 %qscatter_fp8,$(TOP_TESTS))
	@dv/run_test.sh $@ $(PYTHON) dv/py/check_attn.py \
	  $(wildcard $(TEST_DIR)/top-*-qscatter_int8/*_step*.txt $(TEST_DIR)/top-*-qscatter_fp8/*_step*.txt)

py-attn: $(filter %attn_bf16_1ctx %attn_4ctx %mixed_formats,$(TOP_TESTS))
	@dv/run_test.sh $@ $(PYTHON) dv/py/check_attn.py \
	  $(wildcard $(TEST_DIR)/top-*-attn_bf16_1ctx/*_ctx*.txt $(TEST_DIR)/top-*-attn_4ctx/*_ctx*.txt \
	  $(TEST_DIR)/top-*-mixed_formats/*_ctx*.txt)

py-tree: $(filter %tree_attn,$(TOP_TESTS))
	@dv/run_test.sh $@ $(PYTHON) dv/py/check_attn.py $(wildcard $(TEST_DIR)/top-*-tree_attn/*_ctx*.txt)

fv-%:
	@dv/run_test.sh $@ $(SIM) $(SIM_FLAGS) -f dv/formal/tb_$*_fv.f --top tb_$*_fv --seed $(SEED)

# FORMAL PROOFS
# The proofs are independent, so make -j runs them side by side.
PROOFS := qos qos_weights qos_table gather fp32_add

formal: $(addprefix formal-,$(PROOFS))

# The adder's miter has no state, so one SAT call proves it for every operand pair.
formal-fp32_add:
	@mkdir -p $(BUILD_DIR)/formal/fp32_add
	yosys -q -l $(BUILD_DIR)/formal/fp32_add/yosys.log -s dv/formal/elk_fp32_add.ys

formal-%:
	sby -f dv/formal/elk_$*.sby -d $(BUILD_DIR)/formal/$*

# MUTANTS
# Deliberate one-line test bugs, each applied to a copy of the design and run against its test.
mutants:
	MUTANT_DIR=$(BUILD_DIR)/mutants dv/mutants/run.sh all

# COVERAGE
# Line and branch coverage of the design under the top-level and unit tests.
coverage:
	BUILD_DIR=$(BUILD_DIR) SEED=$(SEED) JOBS=$(JOBS) dv/coverage.sh

# ELABORATION CHECK
elab: $(addprefix elab-,$(BUILDS)) elab-qchannel

elab-%:
	$(ELAB) --top elk_vpu $(ELAB_FLAGS) -f rtl/elk_vpu_$*.f

# The Q-channel answers must leave the power controller straight from registers.
elab-qchannel:
	yosys -q -s dv/elab/qchannel_regs.ys

clean:
	rm -rf $(BUILD_DIR)

# FULL-SIZE SYNTHESIS
# The MAC and vector ALU lanes are built once for all their copies, to fit in memory. The run's
# log goes beside its folder, where the summary reads the layout estimate, and the summary sorts
# the failing endpoints by unit.
synth:
	@mkdir -p $(BUILD_DIR)/synth
	$(SYNTH_RUN) rtl/elk_vpu_large.f $(BUILD_DIR)/synth/large elk_vpu $(SYNTH_THREADS) "elk_mac_lane elk_valu_lane" \
	  > $(BUILD_DIR)/synth/large.log 2>&1 || (tail -n 30 $(BUILD_DIR)/synth/large.log; exit 1)
	$(SYNTH_SUMMARY) $(BUILD_DIR)/synth/large

# ONE MODULE OF THE LARGE BUILD ALONE
# make synth-one-elk_mac_lane; SYNTH_PERIOD=2000 builds for that period instead of the clock.
synth-one-%:
	@mkdir -p $(BUILD_DIR)/synth/one
	SYNTH_PERIOD=$(SYNTH_PERIOD) $(SYNTH_RUN) rtl/elk_vpu_large.f $(BUILD_DIR)/synth/one/$*$(SYNTH_PERIOD) $* \
	  $(SYNTH_THREADS) "" > $(BUILD_DIR)/synth/one/$*$(SYNTH_PERIOD).log 2>&1 || \
	  (tail -n 30 $(BUILD_DIR)/synth/one/$*$(SYNTH_PERIOD).log; exit 1)
	$(SYNTH_SUMMARY) $(BUILD_DIR)/synth/one/$*$(SYNTH_PERIOD) $*

# CELLS BY UNIT
# Each unit is synthesized alone, with its ports at the same budgets as the block's, and the
# table sums them. synth-units-large and synth-units-small name the build.
UNITS := elk_frontend elk_rename elk_commit elk_issue elk_xlate elk_gather elk_qos elk_scatter \
  elk_vrf elk_mac elk_valu elk_power

synth-units-%:
	@mkdir -p $(BUILD_DIR)/synth/units-$*
	@for unit in $(UNITS); do \
	  keep=$$(case $$unit in elk_mac) echo elk_mac_lane;; elk_valu) echo elk_valu_lane;; esac); \
	  echo "synthesizing $$unit"; \
	  $(SYNTH_RUN) rtl/elk_vpu_$*.f $(BUILD_DIR)/synth/units-$*/$$unit $$unit $(SYNTH_THREADS) "$$keep" \
	    > $(BUILD_DIR)/synth/units-$*/$$unit.log 2>&1 || exit 1; \
	done
	$(SYNTH_UNIT_TABLE) $(BUILD_DIR)/synth/units-$* $(UNITS)

# LAYOUT OF THE SMALL BUILD
# The flat netlist is made again only when a source or the constraints change. pnr-report reads
# the reports of the last layout again.
SMALL_SOURCES := rtl/elk_vpu_small.f $(shell grep -v '^+' rtl/elk_vpu_small.f) $(wildcard rtl/*.svh) \
  syn/elk_vpu.sdc $(SYNTH_SCRIPT)

# The units, the lanes and rename's free list and reader counts stay modules of their own through
# layout, so that the routed netlist can be proved equal to the RTL one module at a time.
KEPT_MODULES := $(UNITS) elk_mac_lane elk_valu_lane elk_preg_free_list elk_rename_readers

$(SYNTH_NETLIST): $(SMALL_SOURCES)
	$(SYNTH_RUN) rtl/elk_vpu_small.f $(PNR_DIR)/synth elk_vpu $(SYNTH_THREADS) "$(KEPT_MODULES)"

pnr: $(SYNTH_NETLIST)
	rm -rf $(PNR_WORK)
	$(PNR_FLOW) finish
	$(PNR_REPORT)

pnr-report:
	$(PNR_REPORT)

# NETLIST SIGN-OFF OF THE SMALL BUILD (outside CI)
# The routed netlist of make pnr must be equal to the RTL, pass the smoke test, and from unknown
# state leave reset with every control output known. The -synth targets run the same checks on
# the synthesized netlist, for a layout that did not finish routing.
NETLIST_PACKAGES := +incdir+rtl $(shell grep -E '_pkg\.sv$$' rtl/elk_vpu_small.f)
SMALL_TESTBENCH  := $(shell grep -v '^-f' dv/tb/tb_small.f)
SMOKE_ARGS = $(GATESIM_FLAGS) +define+ELK_NETLIST $(NETLIST_PACKAGES) $(SMALL_TESTBENCH) --top tb_elk --seed $(SEED) +test=smoke
RESET_ARGS = $(GATESIM_FLAGS) $(NETLIST_PACKAGES) syn/gatesim/tb_reset_x.sv --top tb_reset_x

signoff: signoff-equiv signoff-smoke signoff-reset

signoff-equiv:
	$(EQUIV_RUN) rtl/elk_vpu_small.f $(ROUTED_NETLIST) $(PNR_DIR)/synth/stages $(SIGNOFF_DIR)/equiv

signoff-smoke:
	@mkdir -p $(SIGNOFF_DIR)/smoke
	$(GATESIM_RUN) smoke $(ROUTED_NETLIST) $(SMOKE_ARGS) +outdir=$(SIGNOFF_DIR)/smoke

signoff-reset:
	$(GATESIM_RUN) reset_x $(ROUTED_NETLIST) $(RESET_ARGS)

signoff-equiv-synth: $(SYNTH_NETLIST)
	$(EQUIV_RUN) rtl/elk_vpu_small.f $(SYNTH_NETLIST) $(PNR_DIR)/synth/stages $(SIGNOFF_DIR)/equiv-synth

# The same proof split by module: each unit and lane module alone, with the modules below it as
# boxes, then the top with the units as boxes. One line for each module.
signoff-equiv-units:
	$(EQUIV_UNITS_RUN) rtl/elk_vpu_small.f $(ROUTED_NETLIST) $(PNR_DIR)/synth/stages $(SIGNOFF_DIR)/equiv-units \
	  $(EQUIV_UNITS)

signoff-equiv-units-synth: $(SYNTH_NETLIST)
	$(EQUIV_UNITS_RUN) rtl/elk_vpu_small.f $(SYNTH_NETLIST) $(PNR_DIR)/synth/stages $(SIGNOFF_DIR)/equiv-units-synth \
	  $(EQUIV_UNITS)

signoff-smoke-synth: $(SYNTH_NETLIST)
	@mkdir -p $(SIGNOFF_DIR)/smoke-synth
	$(GATESIM_RUN) smoke-synth $(SYNTH_NETLIST) $(SMOKE_ARGS) +outdir=$(SIGNOFF_DIR)/smoke-synth

signoff-reset-synth: $(SYNTH_NETLIST)
	$(GATESIM_RUN) reset_x-synth $(SYNTH_NETLIST) $(RESET_ARGS)

# PROTOCOL MODELS (outside CI)
include dv/model/model.mk
