EQ_UNIT_TB := dv/eq/eq_unit_tb.f

# the equalizer off: the output is the interpolator's stream
TESTS += eq_unit_off
eq_unit_off_CMD = $(call sim_cmd,$(EQ_UNIT_TB),tb_eq,2,+CASE=off +seed=2)

# a zero estimate: the input 2L interpolants late, bit for bit
TESTS += eq_unit_zero
eq_unit_zero_CMD = $(call sim_cmd,$(EQ_UNIT_TB),tb_eq,1,+CASE=zero +seed=1)

# search and track of one echo a channel at the three rates, and eight channels at 5 MBd
TESTS += eq_unit_track_1m25 eq_unit_track_2m5 eq_unit_track_5m eq_unit_track_8
eq_unit_track_1m25_CMD = $(call sim_cmd,$(EQ_UNIT_TB),tb_eq,3,+CASE=track +seed=3 +kbd=1250)
eq_unit_track_2m5_CMD = $(call sim_cmd,$(EQ_UNIT_TB),tb_eq,11,+CASE=track +seed=11 +kbd=2500)
eq_unit_track_5m_CMD = $(call sim_cmd,$(EQ_UNIT_TB),tb_eq,13,+CASE=track +seed=13 +kbd=5000)
eq_unit_track_8_CMD = $(call sim_cmd,$(EQ_UNIT_TB),tb_eq_8,4,+CASE=track +seed=4 +kbd=5000)

# a clean channel never starts a track, and a written false start decays to no echo
TESTS += eq_unit_clean eq_unit_false_start
eq_unit_clean_CMD = $(call sim_cmd,$(EQ_UNIT_TB),tb_eq,14,+CASE=clean +seed=14)
eq_unit_false_start_CMD = $(call sim_cmd,$(EQ_UNIT_TB),tb_eq,15,+CASE=false_start +seed=15)

# refused estimate and table accesses, the staging register, an access right after the reset
TESTS += eq_unit_access
eq_unit_access_CMD = $(call sim_cmd,$(EQ_UNIT_TB),tb_eq,6,+CASE=access +seed=6)

# retune, reset, lock loss, clear and writes at every phase of a pending update
TESTS += eq_unit_race
eq_unit_race_CMD = $(call sim_cmd,$(EQ_UNIT_TB),tb_eq,8,+CASE=race +seed=8)

# the delay at both limits and the gain at its range, with their pulses
TESTS += eq_unit_limit eq_unit_saturation
eq_unit_limit_CMD = $(call sim_cmd,$(EQ_UNIT_TB),tb_eq,7,+CASE=limit +seed=7)
eq_unit_saturation_CMD = $(call sim_cmd,$(EQ_UNIT_TB),tb_eq,16,+CASE=saturation +seed=16)

# adapt-off at every phase of a pending update
TESTS += eq_unit_adapt_off
eq_unit_adapt_off_CMD = $(call sim_cmd,$(EQ_UNIT_TB),tb_eq,9,+CASE=adapt_off +seed=9)

# half-symbol intervals of 1.9 and 1.3 samples: the hold and dropped interpolants
TESTS += eq_unit_hold
eq_unit_hold_CMD = $(call sim_cmd,$(EQ_UNIT_TB),tb_eq,10,+CASE=hold +seed=10)

# block boundaries by the output and the token rule
TESTS += eq_unit_block
eq_unit_block_CMD = $(call sim_cmd,$(EQ_UNIT_TB),tb_eq,17,+CASE=block +seed=17)

# the settle count held at its top
TESTS += eq_unit_settle
eq_unit_settle_CMD = $(call sim_cmd,$(EQ_UNIT_TB),tb_eq,12,+CASE=settle +seed=12 +WATCHDOG=6000000)

# slope writes waiting on the engine's reads, cut by the block reset in the macro's setup window
TESTS += eq_unit_table_reset
eq_unit_table_reset_CMD = $(call sim_cmd,$(EQ_UNIT_TB),tb_eq,22,+CASE=table_reset +seed=22)

# the recommended pulse table of the models against the sizing script's words
EQ_TABLE_RATES := 1250 2500 5000
EQ_TABLE_ROLLOFFS := 25 35
TESTS += eq_unit_table
eq_unit_table_CMD = mkdir -p $(BUILD)/eq/table && \
	$(foreach rate,$(EQ_TABLE_RATES),$(foreach rolloff,$(EQ_TABLE_ROLLOFFS),\
	$(PYTHON) dv/eq/eq_taps.py --table --rate $(rate)e3 --roll-off 0.$(rolloff) \
	> $(BUILD)/eq/table/table_$(rate)_$(rolloff).txt &&)) \
	$(call sim_cmd,$(EQ_UNIT_TB),tb_eq,18,+CASE=table +seed=18 +table_dir=$(BUILD)/eq/table)

# every interpolant exactly zero
TESTS += eq_unit_zero_input
eq_unit_zero_input_CMD = $(call sim_cmd,$(EQ_UNIT_TB),tb_eq,19,+CASE=zero_input +seed=19)

# taps held at their range
TESTS += eq_unit_tap_range
eq_unit_tap_range_CMD = $(call sim_cmd,$(EQ_UNIT_TB),tb_eq,20,+CASE=tap_range +seed=20)

# results gone stale late
TESTS += eq_unit_stale
eq_unit_stale_CMD = $(call sim_cmd,$(EQ_UNIT_TB),tb_eq,21,+CASE=stale +seed=21)

# double-precision study and word-length sweep, outside CI; the study exits 1 while the
# targets that it checks are missed
.PHONY: eq-study eq-sweep
eq-study:
	mkdir -p $(BUILD)/eq
	$(PYTHON) dv/eq/eq_study.py --out $(BUILD)/eq/eq_study.json

eq-sweep:
	mkdir -p $(BUILD)/eq
	$(PYTHON) dv/eq/eq_sweep.py --out $(BUILD)/eq/eq_sweep.json

# their short forms: the pulse table, the window's bias, the search statistics, no harm,
# two echo cases and the chosen word lengths
TESTS += eq_study_quick eq_sweep_quick
eq_study_quick_CMD = mkdir -p $(BUILD)/eq && $(PYTHON) dv/eq/eq_study.py --quick --out $(BUILD)/eq/study_quick.json
eq_sweep_quick_CMD = mkdir -p $(BUILD)/eq && $(PYTHON) dv/eq/eq_sweep.py --quick --out $(BUILD)/eq/sweep_quick.json
