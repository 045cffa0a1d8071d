# the transmitter alone: table load, frames against the ideal waveform, a time step and a disable
TESTS += tx_sanity
tx_sanity_CMD = $(call sim_cmd,dv/tx/tx_tb.f,tb_tx,1,)

# both linters on the transmitter alone, until the top instantiates it
TESTS += tx_lint
tx_lint_CMD = $(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f dv/tx/tx_rtl.f --top-module cbm_tx && $(SLANG) -f dv/tx/tx_rtl.f --top cbm_tx 2>&1 | tee /dev/stderr | grep -q 'Build succeeded: 0 errors, 0 warnings'

# waveform targets on the RTL: three epochs of continuous frames against the ideal waveform
define tx_wave
TESTS += tx_wave_$(1)
tx_wave_$(1)_CMD = mkdir -p $$(BUILD)/tx && \
  $$(call sim_cmd,dv/tx/tx_tb.f,tb_tx,$(5),+symbol_ns=$(2) +roll_off=$(3) +bin=$(4) +measure_epochs=3 +dump=$$(BUILD)/tx/wave_$(1).txt) && \
  $$(PYTHON) dv/tx/check_targets.py --dump $$(BUILD)/tx/wave_$(1).txt --period $(2) --roll-off $(3) --bin $(4)
endef
$(eval $(call tx_wave,1m25_a25,800,0.25,3,11))
$(eval $(call tx_wave,1m25_a35,800,0.35,13,12))
$(eval $(call tx_wave,2m5_a25,400,0.25,7,13))
$(eval $(call tx_wave,2m5_a35,400,0.35,2,14))
$(eval $(call tx_wave,5m_a25,200,0.25,11,15))
$(eval $(call tx_wave,5m_a35,200,0.35,5,16))

# word-length sweep of the transmitter's multipliers and the targets on the bit-level model
TESTS += tx_sweep
tx_sweep_CMD = $(PYTHON) dv/tx/sweep_tx.py --seed 1

# on-time offsets at 1.25 MBd: zero, the largest either side, and one beyond the bound that is clamped
TESTS += tx_offset_zero tx_offset_max tx_offset_min tx_offset_clamp
tx_offset_zero_CMD = $(call sim_cmd,dv/tx/tx_tb.f,tb_tx,21,+symbol_ns=800 +offset_ns=0 +measure_epochs=3)
tx_offset_max_CMD = $(call sim_cmd,dv/tx/tx_tb.f,tb_tx,22,+symbol_ns=800 +offset_ns=99999.99998 +measure_epochs=3)
tx_offset_min_CMD = $(call sim_cmd,dv/tx/tx_tb.f,tb_tx,23,+symbol_ns=800 +offset_ns=-99999.99998 +measure_epochs=3)
tx_offset_clamp_CMD = $(call sim_cmd,dv/tx/tx_tb.f,tb_tx,24,+symbol_ns=800 +offset_ns=-150000 +measure_epochs=3)

TX_UNIT_TB := dv/tx/tx_unit_tb.f
# each case's watchdog is about twice its end, so that a run that stalls ends soon

# $(1) name, $(2) seed, $(3) plusargs, $(4) roll-off, $(5) carrier bin, $(6) whole frames to decode, $(7) check options
define tx_wave_run
TESTS += $(1)
$(1)_CMD = mkdir -p $$(BUILD)/tx && \
  $$(call sim_cmd,$$(TX_UNIT_TB),tb_tx_unit,$(2),$(3) +alpha=$(4) +bin=$(5) +dump=$$(BUILD)/tx/$(1).txt +frames_dump=$$(BUILD)/tx/$(1)_frames.txt) && \
  $$(PYTHON) dv/tx/tx_wave_check.py $$(BUILD)/tx/$(1).txt $$(BUILD)/tx/$(1)_frames.txt --alpha $(4) --bin $(5) --min-frames $(6) $(7)
endef

# waveform targets against the double-precision transmitter, both roll-offs at every rate
$(eval $(call tx_wave_run,tx_unit_wave_1m25_a25,1,+CASE=wave +rate=1250000 +frames=3 +ppm=5 +WATCHDOG=800000,0.25,3,2,))
$(eval $(call tx_wave_run,tx_unit_wave_1m25_a35,2,+CASE=wave +rate=1250000 +frames=3 +ppm=-5 +WATCHDOG=800000,0.35,11,2,))
$(eval $(call tx_wave_run,tx_unit_wave_2m5_a25,3,+CASE=wave +rate=2500000 +frames=6 +ppm=-5 +WATCHDOG=600000,0.25,15,5,))
$(eval $(call tx_wave_run,tx_unit_wave_2m5_a35,4,+CASE=wave +rate=2500000 +frames=6 +ppm=5 +WATCHDOG=600000,0.35,3,5,))
$(eval $(call tx_wave_run,tx_unit_wave_5m_a25,5,+CASE=wave +rate=5000000 +frames=12 +ppm=0 +WATCHDOG=500000,0.25,11,11,))
$(eval $(call tx_wave_run,tx_unit_wave_5m_a35,6,+CASE=wave +rate=5000000 +frames=12 +ppm=2 +WATCHDOG=500000,0.35,15,11,))

# first frame after enable and after two jams, at offsets of zero and the two extremes
$(eval $(call tx_wave_run,tx_unit_offset_zero,7,+CASE=offset +rate=1250000 +offset=0 +WATCHDOG=1700000,0.25,3,5,))
$(eval $(call tx_wave_run,tx_unit_offset_neg,8,+CASE=offset +rate=1250000 +offset=-6553599999 +WATCHDOG=1500000,0.25,3,5,))
$(eval $(call tx_wave_run,tx_unit_offset_pos,9,+CASE=offset +rate=1250000 +offset=6553599999,0.25,3,5,))

# registers off the whole-symbols rule and a short epoch length: frames decode and keep their own on-time points
$(eval $(call tx_wave_run,tx_unit_rule,10,+CASE=rule +rate=1250000,0.25,3,8,--no-targets --edge-symbols 12))

# offsets of one epoch either way: records and waveform at the clamped on-time points
$(eval $(call tx_wave_run,tx_unit_offset_clamp,14,+CASE=clamp +rate=2500000 +WATCHDOG=900000,0.35,5,4,))

TESTS += tx_unit_disable
tx_unit_disable_CMD = $(call sim_cmd,$(TX_UNIT_TB),tb_tx_unit,11,+CASE=disable +rate=5000000 +WATCHDOG=300000)

TESTS += tx_unit_soft_reset
tx_unit_soft_reset_CMD = mkdir -p $(BUILD)/tx && \
  $(call sim_cmd,$(TX_UNIT_TB),tb_tx_unit,12,+CASE=soft_reset +rate=2500000 +WATCHDOG=700000 +dump=$(BUILD)/tx/tx_unit_soft_reset.txt +frames_dump=$(BUILD)/tx/tx_unit_soft_reset_frames.txt) && \
  $(PYTHON) dv/tx/tx_wave_check.py $(BUILD)/tx/tx_unit_soft_reset.txt $(BUILD)/tx/tx_unit_soft_reset_frames.txt --alpha 0.25 --bin 3 --min-frames 3

# the block reset over one rising edge while idle, with the assertions on
TESTS += tx_unit_reset_edge
tx_unit_reset_edge_CMD = $(call sim_cmd,$(TX_UNIT_TB),tb_tx_unit,18,+CASE=reset_edge +rate=5000000 +WATCHDOG=12000)

TESTS += tx_unit_saturation
tx_unit_saturation_CMD = $(call sim_cmd,$(TX_UNIT_TB),tb_tx_unit,13,+CASE=saturation +rate=5000000 +gain=ffff +WATCHDOG=150000)

# frames of 10,000 symbols in 50 us epochs: a frame latched while two wait is dropped, with no record
TESTS += tx_unit_queue
tx_unit_queue_CMD = $(call sim_cmd,$(TX_UNIT_TB),tb_tx_unit,15,+CASE=queue +rate=5000000 +WATCHDOG=250000)

# time steps right after a tick, while the tails leave and while idle, then a second enable
$(eval $(call tx_wave_run,tx_unit_steps,16,+CASE=steps +rate=5000000 +WATCHDOG=650000,0.25,3,2,))

# gain, carrier and timecode fields committed while sending, the carrier at last off the bin centers
$(eval $(call tx_wave_run,tx_unit_live,17,+CASE=live +rate=2500000 +WATCHDOG=550000,0.35,3,4,--retuned))
