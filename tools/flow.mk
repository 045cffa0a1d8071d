# elaboration check and synthesis

ELAB_TOOL_VERSION := gatesyn --version

# $(1) build file list, $(2) top, $(3) trusted model list, $(4) log
elab_cmd = gatesyn lint --top $(2) --rules chip --no-latches --portable \
	$(foreach model,$(shell grep -v '^\s*\#' $(3)),--ours $(dir $(3))$(model)) -F $(1) > $(4) 2>&1

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_MACROS ?= fakeram7_64x256 fakeram7_256x32 fakeram7_2048x39
SYNTH_THREADS ?= $(shell nproc)

# $(1) build file list, $(2) top, $(3) output folder, $(4) constraints
# the period comes from the constraints alone
synth_cmd = mkdir -p $(3) && gatesyn tools/synth.tcl $(1) $(2) $(3) $(ASAP7_LIB_DIR) $(4) \
	"$(SYNTH_MACROS)" $(SYNTH_THREADS) > $(3)/synth.log 2>&1 \
	|| { tail -n 20 $(3)/synth.log; exit 1; }

TOOLS_USED := poppy gatesyn

.PHONY: tools-check
tools-check:
	@for tool in $(TOOLS_USED); do command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done
	@echo "tools present: $(TOOLS_USED)"
