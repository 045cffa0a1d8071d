TESTS += dpll_target
dpll_target_CMD = $(call sim_cmd,dv/dpll/dpll_tb.f,tb_dpll,1,+test=target)

TESTS += dpll_functions
dpll_functions_CMD = $(call sim_cmd,dv/dpll/dpll_tb.f,tb_dpll,1,+test=functions)

# the discipline loop's three steady-state figures against their limit
.PHONY: dpll-report
dpll-report:
	@mkdir -p $(BUILD)/dpll
	@( $(call sim_cmd,dv/dpll/dpll_tb.f,tb_dpll,1,+test=target) ) > $(BUILD)/dpll/target.log 2>&1; \
	rc=$$?; grep '^dpll_target' $(BUILD)/dpll/target.log; \
	lines=$$(grep -c '^dpll_target' $(BUILD)/dpll/target.log); \
	if [ $$rc -ne 0 ] || [ $$lines -ne 3 ]; then \
	  echo "dpll-report: FAIL (exit $$rc, $$lines of 3 figures)"; exit 1; \
	fi; echo "dpll-report: all three within limit"

# word-length sweeps of the loop gains, the integrator fraction, the edge code and the exact products
.PHONY: time-sweep
time-sweep:
	$(PYTHON) dv/nco/code_sweep.py
	$(PYTHON) dv/dpll/gain_sweep.py
	$(PYTHON) dv/dpll/product_sweep.py

TESTS += dpll_product_sweep
dpll_product_sweep_CMD = $(PYTHON) dv/dpll/product_sweep.py --check

TESTS += dpll_random_state
dpll_random_state_CMD = $(call sim_cmd_random,dv/dpll/dpll_tb.f,tb_dpll,4,+test=functions,cbm_dpll)

# term and frequency clamps at their limits, holdover at the low limit, disable and preload cases
TESTS += dpll_limits
dpll_limits_CMD = $(call sim_cmd,dv/dpll/dpll_tb.f,tb_dpll,1,+test=limits)

# the jam kept over a disable and enable, and a software load that meets an update or a loss
TESTS += dpll_reenable
dpll_reenable_CMD = $(call sim_cmd,dv/dpll/dpll_tb.f,tb_dpll,1,+test=reenable)
