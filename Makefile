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
include $(sort $(wildcard dv/*/tests.mk))

LOGS := $(addprefix $(BUILD)/logs/,$(addsuffix .log,$(TESTS)))

.PHONY: all ci test lint elab clean list-tests

all: lint elab test

ci: lint elab test formal coverage mutants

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
	echo $$rc > $(BUILD)/logs/$*.rc; \
	echo "$$(( $$(date +%s) - start ))" > $(BUILD)/logs/$*.time

test:
	@rm -f $(LOGS) $(LOGS:.log=.rc)
	@$(MAKE) --no-print-directory -j$(JOBS) $(LOGS)
	@$(PYTHON) dv/scripts/summarize.py --logs $(BUILD)/logs --known dv/known_failing.txt $(TESTS)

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
.PHONY: synth
synth:
	$(MAKE) --no-print-directory -k $(addprefix synth-,$(BUILDS))

synth-%:
	rm -f $(BUILD)/synth/$*/timing.txt
	$(call synth_cmd,rtl/cbm_$*.f,cbm_top_$*,$(BUILD)/synth/$*,syn/cbm.sdc)
	$(PYTHON) syn/timing_summary.py --timing $(BUILD)/synth/$*/timing.txt \
		--file-list rtl/cbm_$*.f --top cbm_top_$* --out $(BUILD)/synth/$*/summary.txt

# formal: proofs at small sizes, then the same properties as concurrent assertions in simulation
SBY ?= sby
FORMAL_PROOFS := seq_isolation fifo_order

.PHONY: formal formal-sim
formal: $(addprefix formal-,$(FORMAL_PROOFS)) formal-sim

formal-sim:
	$(call sim_cmd,formal/seq_isolation_tb.f,tb_seq_isolation,1,+seed=1)
	$(call sim_cmd,formal/seq_isolation_tb.f,tb_seq_isolation,2,+seed=2 +define+SMALL)
	$(call sim_cmd,formal/fifo_order_tb.f,tb_fifo_order,3,+seed=3)

formal-%:
	mkdir -p $(BUILD)/formal
	$(SBY) -f --prefix $(BUILD)/formal/$* formal/$*.sby

# coverage: line and branch coverage of the RTL, measured by Verilator on the receive and system tests
.PHONY: coverage
coverage:
	$(PYTHON) dv/coverage/run_coverage.py --runs dv/coverage/runs.txt \
		--exclusions dv/coverage/exclusions.txt --build $(BUILD)/coverage \
		--jobs $(JOBS) --verilator $(VERILATOR)
