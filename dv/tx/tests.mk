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
