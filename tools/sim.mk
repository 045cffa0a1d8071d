# simulator and synthesis commands for the project's make targets

SIM_VERSION_CMD := poppy --version

# one thread a run for the simulation and one for the builds beside it, because make runs
# one test a slot and the extra threads cost more CPU in a full pool with the same log
# (twoway_5ns_10db_s1: 93 s against 106 s with one simulation thread; rx_toa_10db_s1: 26.1 s
# against 31.9 s with one build thread as well)
SIM_THREADS ?= 1
SIM_BUILD_THREADS ?= 1
SIM_THREAD_OPTIONS = --threads $(SIM_THREADS) --build-threads $(SIM_BUILD_THREADS)

# $(1) file list, $(2) top module, $(3) seed, $(4) plusargs and defines
sim_cmd = poppy sim $(SIM_THREAD_OPTIONS) -f $(1) --top $(2) --seed $(3) $(4)

# $(1) file list, $(2) top module, $(3) seed, $(4) plusargs, $(5) module started from random state
sim_cmd_random = poppy sim $(SIM_THREAD_OPTIONS) -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(5) $(4)

# compile and elaborate only; the same words as sim_cmd
sim_build_check = $(subst poppy sim ,poppy elab ,$(1))

# gate-level netlists run with the platform's cell models, without their timing
ASAP7_CELL_MODELS ?= $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v)

# $(1) file list, $(2) netlist, $(3) top module, $(4) seed, $(5) plusargs
gate_sim_cmd = poppy sim -nospecify $(foreach model,$(ASAP7_CELL_MODELS),-v $(model)) \
	-F $(1) $(2) --top $(3) --seed $(4) $(5)
