[tasks]
large_ch1_stop0
large_ch0_stop1

[options]
mode prove
# every property is inductive within 21 cycles (one frame and the pipeline), so the
# induction proves them at this depth, while pdr finds any counterexample deeper than it
depth 28

[engines]
smtbmc yices
abc pdr

[script]
large_ch1_stop0: read_slang -DSYNTHESIS -DFORMAL -I. cbm_pkg.sv cbm_chz_pkg.sv cbm_seq.sv cbm_seq_isolation.sv --top cbm_seq_isolation -G NumInputs=2 -G NumChannels=3 -G Observed=1 -G Stopped=0
large_ch0_stop1: read_slang -DSYNTHESIS -DFORMAL -I. cbm_pkg.sv cbm_chz_pkg.sv cbm_seq.sv cbm_seq_isolation.sv --top cbm_seq_isolation -G NumInputs=2 -G NumChannels=3 -G Observed=0 -G Stopped=1
prep -top cbm_seq_isolation
async2sync

[files]
rtl/common/cbm_pkg.sv
rtl/chz/cbm_chz_pkg.sv
rtl/common/cbm_assert.svh
rtl/demod/cbm_seq.sv
formal/cbm_seq_isolation.sv
