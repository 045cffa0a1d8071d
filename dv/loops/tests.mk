LOOPS_SEEDS := 0 1 2 3 4 5 6 7

TESTS += $(addprefix loops_acq_,$(LOOPS_SEEDS))
$(foreach seed,$(LOOPS_SEEDS),$(eval loops_acq_$(seed)_CMD = \
  $(call sim_cmd,dv/loops/tb_loops.f,tb_loops,1,+model_seed=$(seed))))

TESTS += loops_acq_random_timing
loops_acq_random_timing_CMD = $(call sim_cmd_random,dv/loops/tb_loops.f,tb_loops,3,+model_seed=8,cbm_timing)

TESTS += loops_acq_random_carrier
loops_acq_random_carrier_CMD = $(call sim_cmd_random,dv/loops/tb_loops.f,tb_loops,4,+model_seed=9,cbm_carrier)

TESTS += loops_farrow_exact
loops_farrow_exact_CMD = mkdir -p $(BUILD)/loops && \
  $(call sim_cmd,dv/loops/tb_loops.f,tb_loops,1,+model_seed=0 +dump=$(BUILD)/loops/farrow.txt) && \
  $(PYTHON) dv/loops/farrow_check.py $(BUILD)/loops/farrow.txt

.PHONY: loops-sweep
loops-sweep:
	$(PYTHON) dv/loops/sweep_loops.py

TESTS += loops_acq_level_low loops_acq_level_high
loops_acq_level_low_CMD = $(call sim_cmd,dv/loops/tb_loops.f,tb_loops,1,+model_seed=10 +level=13000)
loops_acq_level_high_CMD = $(call sim_cmd,dv/loops/tb_loops.f,tb_loops,1,+model_seed=11 +level=21299)

TESTS += loops_acq_level_m30
loops_acq_level_m30_CMD = $(call sim_cmd,dv/loops/tb_loops.f,tb_loops,1,+model_seed=12 +level=518)

LOOPS_SWEEP_SEEDS := 0 1 2 3 4 5 6 7 $(shell seq 20 39)

.PHONY: loops-acq-seeds
loops-acq-seeds:
	mkdir -p $(BUILD)/loops_seeds
	for seed in $(LOOPS_SWEEP_SEEDS); do \
	  $(call sim_cmd,dv/loops/tb_loops.f,tb_loops,1,+model_seed=$$seed) > $(BUILD)/loops_seeds/seed_$$seed.log 2>&1; \
	done; \
	$(call sim_cmd,dv/loops/tb_loops.f,tb_loops,1,+model_seed=10 +level=13000) > $(BUILD)/loops_seeds/seed_10.log 2>&1; \
	$(call sim_cmd,dv/loops/tb_loops.f,tb_loops,1,+model_seed=11 +level=21299) > $(BUILD)/loops_seeds/seed_11.log 2>&1; \
	$(call sim_cmd,dv/loops/tb_loops.f,tb_loops,1,+model_seed=12 +level=518) > $(BUILD)/loops_seeds/seed_12.log 2>&1; \
	$(PYTHON) dv/loops/acq_seeds.py $(BUILD)/loops_seeds/seed_*.log

.PHONY: loops-lock-noise
loops-lock-noise:
	$(PYTHON) dv/loops/lock_noise.py

# carriers starting 250 to 550 symbols after a channel reset, at 5 MBd
TESTS += loops_onset_5m
loops_onset_5m_CMD = $(call sim_cmd,dv/loops/tb_loops.f,tb_loops,1,+model_seed=1 +onsets=640)

ONSET_STUDY_SEEDS := $(shell seq 200 215)
ONSET_STUDY_RATES := 5e6 2.5e6 1.25e6

.PHONY: loops-onset-study
loops-onset-study:
	rm -rf $(BUILD)/onset_study
	mkdir -p $(addprefix $(BUILD)/onset_study/,$(ONSET_STUDY_RATES))
	$(MAKE) --no-print-directory -j$(JOBS) $(foreach rate,$(ONSET_STUDY_RATES),\
	  $(foreach seed,$(ONSET_STUDY_SEEDS),$(BUILD)/onset_study/$(rate)/seed_$(seed).log))
	$(PYTHON) dv/loops/onset_study.py $(addprefix $(BUILD)/onset_study/,$(ONSET_STUDY_RATES))

# a run that fails its lock bound still counts in the summary
$(BUILD)/onset_study/%.log:
	$(call sim_cmd,dv/loops/tb_loops.f,tb_loops,1,+model_seed=$(subst seed_,,$(notdir $*)) \
	  +onsets=160 +onset_rate=$(patsubst %/,%,$(dir $*))) > $@ 2>&1; true
