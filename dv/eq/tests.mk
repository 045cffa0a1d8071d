# zero taps without adaptation: the input 2L interpolants late, bit for bit
TESTS += eq_unit_zero_taps
eq_unit_zero_taps_CMD = $(call sim_cmd,dv/eq/eq_unit_tb.f,tb_eq,1,+CASE=zero_taps)

# the equalizer off: the output is the input in the same cycle
TESTS += eq_unit_off
eq_unit_off_CMD = $(call sim_cmd,dv/eq/eq_unit_tb.f,tb_eq,2,+CASE=off +seed=2)

# adaptation at 1.25 MBd on an echo of 0.2 through the composite pulse, against the model
TESTS += eq_unit_adapt
eq_unit_adapt_CMD = $(call sim_cmd,dv/eq/eq_unit_tb.f,tb_eq,3,+CASE=adapt +seed=3 +kbd=1250)

# the same at 5 MBd with eight channels
TESTS += eq_unit_adapt_8
eq_unit_adapt_8_CMD = $(call sim_cmd,dv/eq/eq_unit_tb.f,tb_eq_8,4,+CASE=adapt +seed=4 +kbd=5000)

# tap writes, clears and commits on idle, compute and update tokens
TESTS += eq_unit_boundary
eq_unit_boundary_CMD = $(call sim_cmd,dv/eq/eq_unit_tb.f,tb_eq,5,+CASE=boundary +seed=5)

# refused writes, unmapped words and an access in the first cycle after the reset
TESTS += eq_unit_access
eq_unit_access_CMD = $(call sim_cmd,dv/eq/eq_unit_tb.f,tb_eq,6,+CASE=access +seed=6)

# a tap held at its range with a saturation pulse
TESTS += eq_unit_saturation
eq_unit_saturation_CMD = $(call sim_cmd,dv/eq/eq_unit_tb.f,tb_eq,7,+CASE=saturation +seed=7)

# a channel reset mid-adaptation leaves the other channel bit-identical
TESTS += eq_unit_reset
eq_unit_reset_CMD = $(call sim_cmd,dv/eq/eq_unit_tb.f,tb_eq,8,+CASE=reset +seed=8)

# lock loss clears the taps and restarts the settle count
TESTS += eq_unit_lock_loss
eq_unit_lock_loss_CMD = $(call sim_cmd,dv/eq/eq_unit_tb.f,tb_eq,9,+CASE=lock_loss +seed=9)

# half-symbol intervals of 1.9 and 1.3 samples: the hold and dropped interpolants
TESTS += eq_unit_hold
eq_unit_hold_CMD = $(call sim_cmd,dv/eq/eq_unit_tb.f,tb_eq,10,+CASE=hold +seed=10)

TESTS += eq_unit_settle
eq_unit_settle_CMD = $(call sim_cmd,dv/eq/eq_unit_tb.f,tb_eq,12,+CASE=settle +seed=12 +WATCHDOG=6000000)

# adaptation at 2.5 MBd with its composite pulse and constants
TESTS += eq_unit_adapt_2m5
eq_unit_adapt_2m5_CMD = $(call sim_cmd,dv/eq/eq_unit_tb.f,tb_eq,11,+CASE=adapt +seed=11 +kbd=2500)

# double-precision study and word-length sweep, outside CI; the study exits 1 while the
# targets that it checks are missed
.PHONY: eq-study eq-sweep
eq-study:
	mkdir -p $(BUILD)/eq
	$(PYTHON) dv/eq/eq_study.py --out $(BUILD)/eq/eq_study.json

eq-sweep:
	mkdir -p $(BUILD)/eq
	$(PYTHON) dv/eq/eq_sweep.py --out $(BUILD)/eq/eq_sweep.json

# their short forms: the no-echo behaviour and the chosen word lengths
TESTS += eq_study_quick eq_sweep_quick
eq_study_quick_CMD = mkdir -p $(BUILD)/eq && $(PYTHON) dv/eq/eq_study.py --quick --out $(BUILD)/eq/study_quick.json
eq_sweep_quick_CMD = mkdir -p $(BUILD)/eq && $(PYTHON) dv/eq/eq_sweep.py --quick --out $(BUILD)/eq/sweep_quick.json
