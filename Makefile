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

ci: lint elab test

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

# mutants: deliberate one-line faults applied to copies of the tree
.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(JOBS)
