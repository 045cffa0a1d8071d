# acquisition study: the slowest acquisition runs with the probe, outside make test
ACQ_STUDY_RUNS := rx_acq_1m25 rx_large_acq_5m
ACQ_STUDY_DIR := $(BUILD)/acq_study
ACQ_STUDY_LOGS := $(foreach r,$(ACQ_STUDY_RUNS),$(ACQ_STUDY_DIR)/probe/$(r).log $(ACQ_STUDY_DIR)/zero/$(r).log)

.PHONY: rx-acq-study

rx-acq-study:
	@rm -rf $(ACQ_STUDY_DIR)
	@$(MAKE) --no-print-directory -j$(JOBS) $(ACQ_STUDY_LOGS)
	$(PYTHON) dv/rx/acq_study.py --logs $(ACQ_STUDY_DIR) $(ACQ_STUDY_RUNS)

# a run may fail its acquisition check, so its exit code is kept for the script
$(ACQ_STUDY_DIR)/probe/%.log:
	@mkdir -p $(@D)
	@echo "run $* with the acquisition probe"
	@( $($*_CMD) +define+ACQ_PROBE ) > $@ 2>&1; echo $$? > $(@:.log=.rc)

$(ACQ_STUDY_DIR)/zero/%.log:
	@mkdir -p $(@D)
	@echo "run $* with the frequency integrator zero at onset"
	@( $($*_CMD) +define+ACQ_PROBE +onset_freq=zero ) > $@ 2>&1; echo $$? > $(@:.log=.rc)

# Onsets at 5 MBd on the large build, eight a run, outside make test: carriers at 6 dB,
# 150 to 200 kHz of either sign, starting 250 to 550 symbols after the enable, on noise of
# 1,800 codes RMS. The plain form has no echo and the equalizer off, the eq form an echo of
# 0.1 at 2 to 4 symbols with the equalizer on and adapting from the enable. Both forms run
# the same seeds, so each seed places the same carriers and onsets in both.
RX_ONSET_5M_SWEEP_SEEDS := $(shell seq 1000 1124)
RX_ONSET_5M_FORMS := plain eq
RX_ONSET_5M_ARGS := +CASE=onset +esn0=6 +rate=5000000 +noise=0.219727 +onset_min=250 \
  +onset_max=550 +offset_low=150000 +offset_high=200000 +lock_times +watchdog=400000
RX_ONSET_5M_plain := +echo=0
RX_ONSET_5M_eq := +echo=0.1 +echo_low=2 +echo_high=4 +equalizer
RX_ONSET_5M_SWEEP_DIR := $(BUILD)/onset_5m_sweep
RX_ONSET_5M_SWEEP_LOGS := $(foreach f,$(RX_ONSET_5M_FORMS),\
  $(foreach s,$(RX_ONSET_5M_SWEEP_SEEDS),$(RX_ONSET_5M_SWEEP_DIR)/$(f)_s$(s).log))

# the command of one form and seed, used by the sweep and by the tests that repeat its seeds
rx_onset_5m_cmd = $(call sim_cmd,$(RX_TB),tb_rx_large,$(2),$(RX_ONSET_5M_ARGS) +seed=$(2) $(RX_ONSET_5M_$(1)))

.PHONY: rx-onset-5m-sweep

rx-onset-5m-sweep:
	@rm -rf $(RX_ONSET_5M_SWEEP_DIR)
	@$(MAKE) --no-print-directory -j$(JOBS) $(RX_ONSET_5M_SWEEP_LOGS)
	$(PYTHON) dv/rx/onset_sweep.py --report $(RX_ONSET_5M_SWEEP_DIR)/report.txt \
	  $(RX_ONSET_5M_SWEEP_LOGS)

# a late onset fails its run, so the exit code is kept for the script
$(RX_ONSET_5M_SWEEP_DIR)/%.log:
	@mkdir -p $(@D)
	@echo "run onset sweep $*"
	@( $(call rx_onset_5m_cmd,$(firstword $(subst _s, ,$*)),$(lastword $(subst _s, ,$*))) ) \
	  > $@ 2>&1; echo $$? > $(@:.log=.rc); times > $(@:.log=.cpu)
