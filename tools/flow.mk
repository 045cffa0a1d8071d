# elaboration check and synthesis

ELAB_TOOL_VERSION := gatesyn --version

# $(1) build file list, $(2) top, $(3) trusted model list, $(4) log
elab_cmd = gatesyn lint --top $(2) --rules chip --no-latches --portable \
	$(foreach model,$(shell grep -v '^\s*\#' $(3)),--ours $(dir $(3))$(model)) -F $(1) > $(4) 2>&1

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_MACROS ?= fakeram7_64x256 fakeram7_256x32 fakeram7_2048x39
SYNTH_THREADS ?= $(shell nproc)

# $(1) build file list, $(2) top, $(3) output folder, $(4) constraint files, read in order,
# $(5) top parameters (name=value), $(6) folder for the equivalence stages, both optional
# the period comes from the constraints alone
synth_cmd = mkdir -p $(3) && gatesyn tools/synth.tcl $(1) $(2) $(3) $(ASAP7_LIB_DIR) "$(4)" \
	"$(SYNTH_MACROS)" $(SYNTH_THREADS) "$(5)" "$(6)" > $(3)/synth.log 2>&1 \
	|| { tail -n 20 $(3)/synth.log; exit 1; }

# place and route under the stock flow
LAYOUT_EXE ?= $(shell command -v laypnr)
PNR_CORES ?= 4

# $(1) flow config, $(2) work folder, $(3) variables for the config
# the outer make's flags are dropped, so that the flow's own make sees none of ours
pnr_cmd = mkdir -p $(2) && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) OPENROAD_EXE=$(LAYOUT_EXE) \
	NUM_CORES=$(PNR_CORES) $(3) finish > $(2)/flow.log 2>&1 \
	|| { tail -n 30 $(2)/flow.log; exit 1; }

# $(1) file list, $(2) top, $(3) top parameters, $(4) netlist, $(5) synthesis folder, $(6) work folder
# only an exit code of 0 is a pass
equivalence_cmd = tools/equivalence.sh $(1) $(2) "$(3)" $(4) $(5) $(6) $(ASAP7_LIB_DIR) "$(SYNTH_MACROS)"

TOOLS_USED := poppy gatesyn laypnr eqcheck

.PHONY: tools-check
tools-check:
	@for tool in $(TOOLS_USED); do command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done
	@echo "tools present: $(TOOLS_USED)"
