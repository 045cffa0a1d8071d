BUILD ?= build
PYTHON ?= python3
JOBS ?= $(shell nproc)

include tools/sim.mk

TESTS :=
include $(sort $(wildcard dv/*/tests.mk))

LOGS := $(addprefix $(BUILD)/logs/,$(addsuffix .log,$(TESTS)))

.PHONY: all test lint elab clean list-tests

all: lint elab test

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
