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
