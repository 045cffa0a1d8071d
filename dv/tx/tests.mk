# the transmitter alone: table load, frames against the ideal waveform, a time step and a disable
TESTS += tx_sanity
tx_sanity_CMD = $(call sim_cmd,dv/tx/tx_tb.f,tb_tx,1,)

# both linters on the transmitter alone, until the top instantiates it
TESTS += tx_lint
tx_lint_CMD = $(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f dv/tx/tx_rtl.f --top-module cbm_tx && $(SLANG) -f dv/tx/tx_rtl.f --top cbm_tx 2>&1 | tee /dev/stderr | grep -q 'Build succeeded: 0 errors, 0 warnings'

TX_UNIT_TB := dv/tx/tx_unit_tb.f

# $(1) name, $(2) seed, $(3) plusargs, $(4) roll-off, $(5) carrier bin, $(6) whole frames to decode, $(7) check options
define tx_wave_run
TESTS += $(1)
$(1)_CMD = mkdir -p $$(BUILD)/tx && \
  $$(call sim_cmd,$$(TX_UNIT_TB),tb_tx_unit,$(2),$(3) +alpha=$(4) +bin=$(5) +dump=$$(BUILD)/tx/$(1).txt +frames_dump=$$(BUILD)/tx/$(1)_frames.txt) && \
  $$(PYTHON) dv/tx/tx_wave_check.py $$(BUILD)/tx/$(1).txt $$(BUILD)/tx/$(1)_frames.txt --alpha $(4) --bin $(5) --min-frames $(6) $(7)
endef

# waveform targets against the double-precision transmitter, both roll-offs at every rate
$(eval $(call tx_wave_run,tx_wave_1m25_a25,1,+CASE=wave +rate=1250000 +frames=3 +ppm=5,0.25,3,2,))
$(eval $(call tx_wave_run,tx_wave_1m25_a35,2,+CASE=wave +rate=1250000 +frames=3 +ppm=-5,0.35,11,2,))
$(eval $(call tx_wave_run,tx_wave_2m5_a25,3,+CASE=wave +rate=2500000 +frames=6 +ppm=-5,0.25,15,5,))
$(eval $(call tx_wave_run,tx_wave_2m5_a35,4,+CASE=wave +rate=2500000 +frames=6 +ppm=5,0.35,3,5,))
$(eval $(call tx_wave_run,tx_wave_5m_a25,5,+CASE=wave +rate=5000000 +frames=12 +ppm=0,0.25,11,11,))
$(eval $(call tx_wave_run,tx_wave_5m_a35,6,+CASE=wave +rate=5000000 +frames=12 +ppm=2,0.35,15,11,))

# first frame after enable and after two jams, at offsets of zero and the two extremes
$(eval $(call tx_wave_run,tx_offset_zero,7,+CASE=offset +rate=1250000 +offset=0,0.25,3,5,))
$(eval $(call tx_wave_run,tx_offset_neg,8,+CASE=offset +rate=1250000 +offset=-6553599999,0.25,3,5,))
$(eval $(call tx_wave_run,tx_offset_pos,9,+CASE=offset +rate=1250000 +offset=6553599999,0.25,3,5,))

# registers off the whole-symbols rule and a short epoch length: frames decode and keep their own on-time points
$(eval $(call tx_wave_run,tx_rule,10,+CASE=rule +rate=1250000,0.25,3,8,--no-targets --edge-symbols 12))

# offsets of one epoch either way: records and waveform at the clamped on-time points
$(eval $(call tx_wave_run,tx_offset_clamp,14,+CASE=clamp +rate=2500000,0.35,5,4,))

TESTS += tx_disable
tx_disable_CMD = $(call sim_cmd,$(TX_UNIT_TB),tb_tx_unit,11,+CASE=disable +rate=5000000)

TESTS += tx_soft_reset
tx_soft_reset_CMD = mkdir -p $(BUILD)/tx && \
  $(call sim_cmd,$(TX_UNIT_TB),tb_tx_unit,12,+CASE=soft_reset +rate=2500000 +dump=$(BUILD)/tx/tx_soft_reset.txt +frames_dump=$(BUILD)/tx/tx_soft_reset_frames.txt) && \
  $(PYTHON) dv/tx/tx_wave_check.py $(BUILD)/tx/tx_soft_reset.txt $(BUILD)/tx/tx_soft_reset_frames.txt --alpha 0.25 --bin 3 --min-frames 3

TESTS += tx_saturation
tx_saturation_CMD = $(call sim_cmd,$(TX_UNIT_TB),tb_tx_unit,13,+CASE=saturation +rate=5000000 +gain=ffff)

# frames of 10,000 symbols in 50 us epochs: a frame latched while two wait is dropped, with no record
TESTS += tx_queue
tx_queue_CMD = $(call sim_cmd,$(TX_UNIT_TB),tb_tx_unit,15,+CASE=queue +rate=5000000)
