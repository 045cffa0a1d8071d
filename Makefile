.DEFAULT_GOAL := all

BUILD ?= build
PYTHON ?= python3
JOBS ?= $(shell nproc)

include tools/sim.mk
include tools/flow.mk

BUILDS := small large
VERILATOR ?= verilator
SLANG ?= slang

TESTS :=
include $(sort $(wildcard dv/*/tests.mk dv/*/*_tests.mk))

LOGS := $(addprefix $(BUILD)/logs/,$(addsuffix .log,$(TESTS)))

.PHONY: all ci ci-steps test test-costs lint elab clean list-tests

# a nested make takes its slots from the calling make's jobserver, where there is one
sub_jobs = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(JOBS))

all: lint elab test

# every step shares one pool of $(JOBS) slots, so that one step's last long jobs overlap the
# others' work, and coverage and the proofs start first because their longest builds and
# proofs are single jobs
ci: | $(BUILD)/logs
	@rm -f $(BUILD)/logs/ci_steps.txt
	@start=$$(date +%s); $(MAKE) --no-print-directory $(sub_jobs) ci-steps; rc=$$?; \
	echo "make ci: exit $$rc, $$(( $$(date +%s) - start )) s" | tee -a $(BUILD)/logs/ci_steps.txt; \
	exit $$rc

CI_STEPS := coverage formal lint elab test mutants

ci-steps: $(addprefix ci-step-,$(CI_STEPS))

# each step's wall time within the shared pool, for the README's table
ci-step-%: | $(BUILD)/logs
	@start=$$(date +%s); $(MAKE) --no-print-directory $*; rc=$$?; \
	echo "step $*: exit $$rc, $$(( $$(date +%s) - start )) s from its start" \
		| tee -a $(BUILD)/logs/ci_steps.txt; exit $$rc

# lint: both linters on every build
lint: $(addprefix lint-,$(BUILDS))

lint-%: | $(BUILD)/logs
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -F rtl/cbm_$*.f -F rtl/cbm_models.f --top-module cbm_top_$*
	$(SLANG) -F rtl/cbm_$*.f -F rtl/cbm_models.f --top cbm_top_$* > $(BUILD)/logs/slang_$*.log 2>&1 || (cat $(BUILD)/logs/slang_$*.log; exit 1)
	@grep -E 'Build succeeded: 0 errors, 0 warnings' $(BUILD)/logs/slang_$*.log

# elab: no latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,$(BUILDS))

elab-%: | $(BUILD)/logs
	$(call elab_cmd,rtl/cbm_$*.f,cbm_top_$*,rtl/cbm_models.f,$(BUILD)/logs/elab_$*.log) || (cat $(BUILD)/logs/elab_$*.log; exit 1)
	@echo "elab $* clean"

list-tests:
	@echo $(TESTS)

$(BUILD)/logs:
	mkdir -p $@

# a test's outcome is its exit code; the summary reads the codes
$(BUILD)/logs/%.log: | $(BUILD)/logs
	@echo "run $*"
	@start=$$(date +%s); \
	( $($*_CMD) ) > $@ 2>&1; rc=$$?; \
	times > $(BUILD)/logs/$*.cpu; \
	echo $$rc > $(BUILD)/logs/$*.rc; \
	echo "$$(( $$(date +%s) - start ))" > $(BUILD)/logs/$*.time

# the longest tests start first, in the order of their recorded CPU times
TEST_COSTS := dv/scripts/test_costs.txt

test:
	@rm -f $(LOGS) $(LOGS:.log=.rc) $(LOGS:.log=.cpu)
	@order=$$($(PYTHON) dv/scripts/test_costs.py order --costs $(TEST_COSTS) \
		--prefix $(BUILD)/logs/ --suffix .log $(TESTS)) && test -n "$$order" && \
		$(MAKE) --no-print-directory $(sub_jobs) $$order
	@$(PYTHON) dv/scripts/summarize.py --logs $(BUILD)/logs --known dv/known_failing.txt $(TESTS)

# test-costs: the CPU times of the last full test run, for the order above
test-costs:
	$(PYTHON) dv/scripts/test_costs.py record --logs $(BUILD)/logs --out $(TEST_COSTS) $(TESTS)

test-%:
	@rm -f $(BUILD)/logs/$*.log $(BUILD)/logs/$*.rc
	@$(MAKE) --no-print-directory $(BUILD)/logs/$*.log
	@$(PYTHON) dv/scripts/summarize.py --logs $(BUILD)/logs --known dv/known_failing.txt $*

clean:
	rm -rf $(BUILD)

build-check-%:
	$(call sim_build_check,$($*_CMD))

# the whole large build compiles and elaborates
build-check-rtl:
	$(call sim_build_check,$(call sim_cmd,dv/mutants/rtl_check.f,cbm_top_large,1,))

# mutants: deliberate one-line faults applied to copies of the tree
.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(JOBS)

# synth: both builds at the constraints' clock, worst paths per build
# every build runs even when an earlier one misses the clock
SYNTH_SDC := syn/cbm.sdc syn/synth_margin.sdc
# setup uncertainty of synthesis above that of sign-off, for the endpoints that sign-off would fail
SYNTH_MARGIN_PS := 140

.PHONY: synth
synth:
	$(MAKE) --no-print-directory -k $(addprefix synth-,$(BUILDS))

synth-%:
	rm -f $(BUILD)/synth/$*/timing.txt
	$(call synth_cmd,rtl/cbm_$*.f,cbm_top_$*,$(BUILD)/synth/$*,$(SYNTH_SDC))
	$(PYTHON) syn/timing_summary.py --timing $(BUILD)/synth/$*/timing.txt \
		--file-list rtl/cbm_$*.f --top cbm_top_$* --margin $(SYNTH_MARGIN_PS) --out $(BUILD)/synth/$*/summary.txt

# pnr: each build unit by unit, every unit from flow/config.mk and flow/unit.sdc
# largest and most critical units first; the reset synchronizer and the top's glue are not taken
PNR_UNITS := chz timing eq carrier mf mixer framesync toa nco dpll refsel epoch regs seq record chz_frame tx
PNR_PARAMETERS_small := NumInputs=1 NumChannels=2
PNR_PARAMETERS_large := NumInputs=2 NumChannels=8
PNR_UNSIZED_UNITS := chz chz_frame record dpll nco tx
PNR_TWO_SIZE_UNITS := seq regs
PNR_SYNTH_SDC := flow/unit.sdc syn/synth_margin.sdc

pnr_build = $(firstword $(subst -, ,$(1)))
pnr_unit = $(patsubst $(call pnr_build,$(1))-%,%,$(1))
pnr_dir = $(BUILD)/pnr/$(call pnr_build,$(1))/$(call pnr_unit,$(1))
pnr_names = $(if $(filter $(1),$(PNR_UNSIZED_UNITS)),,$(if $(filter $(1),$(PNR_TWO_SIZE_UNITS)),NumInputs NumChannels,NumChannels))
pnr_parameters = $(foreach parameter,$(PNR_PARAMETERS_$(call pnr_build,$(1))),$(if $(filter $(firstword $(subst =, ,$(parameter))),$(call pnr_names,$(call pnr_unit,$(1)))),$(parameter)))

.PHONY: pnr pnr-small pnr-large
pnr:
	$(MAKE) --no-print-directory -k pnr-small pnr-large

# units without size parameters are the same in both builds and are laid out with the small one
PNR_UNITS_small := $(PNR_UNITS)
PNR_UNITS_large := $(filter-out $(PNR_UNSIZED_UNITS),$(PNR_UNITS))

pnr-small pnr-large:
	$(MAKE) --no-print-directory -k $(addprefix $@-,$(PNR_UNITS_$(subst pnr-,,$@)))
	$(PYTHON) flow/check_pnr.py --table $(addprefix $(BUILD)/pnr/$(subst pnr-,,$@)/,$(PNR_UNITS_$(subst pnr-,,$@)))

# the unit is built from the committed RTL, and keeps that copy for its equivalence check
pnr-synth-%: SYNTH_THREADS = $(PNR_CORES)
pnr-synth-%:
	rm -rf $(call pnr_dir,$*)/rtl && mkdir -p $(call pnr_dir,$*)
	git archive HEAD rtl | tar -x -C $(call pnr_dir,$*)
	git rev-parse --short HEAD > $(call pnr_dir,$*)/rtl/commit.txt
	$(call synth_cmd,$(call pnr_dir,$*)/rtl/cbm_core.f,cbm_$(call pnr_unit,$*),$(call pnr_dir,$*)/synth,$(PNR_SYNTH_SDC),$(call pnr_parameters,$*),$(call pnr_dir,$*)/synth/stages)

pnr-layout-%:
	rm -rf $(call pnr_dir,$*)/flow
	$(call pnr_cmd,flow/config.mk,$(call pnr_dir,$*)/flow,UNIT=$(call pnr_unit,$*) \
		UNIT_NETLIST=$(abspath $(call pnr_dir,$*)/synth/cbm_$(call pnr_unit,$*).v) \
		UNIT_MACROS="$$(grep -o 'fakeram7_[0-9x]*' $(call pnr_dir,$*)/synth/cbm_$(call pnr_unit,$*).v | sort -u | tr '\n' ' ')")

pnr-check-%:
	$(PYTHON) flow/check_pnr.py $(call pnr_dir,$*)

# the checker runs after a failed step as well, so that the unit is recorded as failing
pnr-%:
	rm -rf $(call pnr_dir,$*)/pnr_result.txt $(call pnr_dir,$*)/flow $(call pnr_dir,$*)/equivalence
	$(MAKE) --no-print-directory pnr-synth-$* pnr-layout-$*; status=$$?; \
	$(PYTHON) flow/check_pnr.py $(call pnr_dir,$*) && exit $$status

# equivalence: each unit's routed netlist against its RTL, with the synthesis stages as guide
.PHONY: equivalence equivalence-small equivalence-large
equivalence:
	$(MAKE) --no-print-directory -k equivalence-small equivalence-large

equivalence-small equivalence-large:
	$(MAKE) --no-print-directory -k $(addprefix $@-,$(PNR_UNITS_$(subst equivalence-,,$@)))

equivalence-%:
	$(call equivalence_cmd,$(call pnr_dir,$*)/rtl/cbm_core.f,cbm_$(call pnr_unit,$*),$(call pnr_parameters,$*),\
		$(call pnr_dir,$*)/flow/results/asap7/$(call pnr_unit,$*)/base/6_final.v,\
		$(call pnr_dir,$*)/synth,$(call pnr_dir,$*)/equivalence)

# gate: the small build's synthesized netlist in the simulator, one system test and a start from X
GATE_NETLIST = $(BUILD)/synth/small/cbm_top_small.v

.PHONY: gate gate-reset gate-sys gate-netlist
gate: gate-reset gate-sys

gate-netlist:
	@test -f $(GATE_NETLIST) || { echo "missing $(GATE_NETLIST), run make synth-small first"; exit 1; }
	mkdir -p $(BUILD)/gate

gate-reset: gate-netlist
	$(call gate_sim_cmd,flow/gate/reset_gate.f,$(GATE_NETLIST),tb_gate_reset,1,) > $(BUILD)/gate/reset.log 2>&1 \
		|| { tail -n 20 $(BUILD)/gate/reset.log; exit 1; }
	@tail -n 2 $(BUILD)/gate/reset.log

gate-sys: gate-netlist
	$(call gate_sim_cmd,flow/gate/sys_gate.f,$(GATE_NETLIST),tb_sys,1,+CASE=outputs +WATCHDOG=200000) \
		> $(BUILD)/gate/sys.log 2>&1 || { tail -n 20 $(BUILD)/gate/sys.log; exit 1; }
	@tail -n 1 $(BUILD)/gate/sys.log

# formal: proofs at small sizes, then the same properties as concurrent assertions in simulation
SBY ?= sby
FORMAL_PROOFS := seq_isolation seq_isolation_stop seq_isolation_from_reset seq_isolation_other_cut fifo_order

.PHONY: formal formal-sim proofs
formal: proofs formal-sim

# the proofs are independent, so they run side by side
proofs:
	@$(MAKE) --no-print-directory $(sub_jobs) $(addprefix formal-,$(FORMAL_PROOFS))

formal-sim:
	$(call sim_cmd,formal/seq_isolation_tb.f,tb_seq_isolation,1,+seed=1)
	$(call sim_cmd,formal/seq_isolation_tb.f,tb_seq_isolation,2,+seed=2 +define+SMALL)
	$(call sim_cmd,formal/fifo_order_tb.f,tb_fifo_order,3,+seed=3)
	$(call sim_cmd,formal/seq_isolation_tb.f,tb_seq_isolation,4,+seed=4 +define+STOP)

# a proof listed in dv/known_failing.txt passes the target only with a counterexample
formal-%:
	mkdir -p $(BUILD)/formal
	@if grep -qx 'formal-$*' dv/known_failing.txt; then \
		$(SBY) -f --prefix $(BUILD)/formal/$* formal/$*.sby; rc=$$?; \
		if [ $$rc -eq 2 ]; then echo "formal-$*: counterexample found, listed as a known issue"; \
		elif [ $$rc -eq 0 ]; then echo "formal-$*: proved, but listed as a known issue"; \
		else exit $$rc; fi; \
	else \
		$(SBY) -f --prefix $(BUILD)/formal/$* formal/$*.sby; \
	fi

# coverage: line and branch coverage of the RTL, measured by Verilator on the receive and system tests
.PHONY: coverage
coverage:
	$(PYTHON) dv/coverage/run_coverage.py --runs dv/coverage/runs.txt \
		--exclusions dv/coverage/exclusions.txt --build $(BUILD)/coverage \
		--jobs $(JOBS) --verilator $(VERILATOR)

# coverage-extra: the same measure with the receive cases of runs_extra.txt added, outside ci
.PHONY: coverage-extra
coverage-extra:
	$(PYTHON) dv/coverage/run_coverage.py --runs dv/coverage/runs.txt dv/coverage/runs_extra.txt \
		--exclusions dv/coverage/exclusions.txt --build $(BUILD)/coverage_extra \
		--jobs $(JOBS) --verilator $(VERILATOR)
