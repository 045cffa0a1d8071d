# the transmitter alone: table load, frames against the ideal waveform, a time step and a disable
TESTS += tx_sanity
tx_sanity_CMD = $(call sim_cmd,dv/tx/tx_tb.f,tb_tx,1,)

# both linters on the transmitter alone, until the top instantiates it
TESTS += tx_lint
tx_lint_CMD = $(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f dv/tx/tx_rtl.f --top-module cbm_tx && $(SLANG) -f dv/tx/tx_rtl.f --top cbm_tx 2>&1 | tee /dev/stderr | grep -q 'Build succeeded: 0 errors, 0 warnings'
