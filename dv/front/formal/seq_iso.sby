[tasks]
small
large

[options]
mode prove

[engines]
abc pdr

[script]
small: read_slang -DSYNTHESIS -I. cbm_pkg.sv cbm_chz_pkg.sv cbm_seq.sv seq_iso.sv --top seq_iso -G NumInputs=1 -G NumChannels=2 -G Disturbed=1
large: read_slang -DSYNTHESIS -I. cbm_pkg.sv cbm_chz_pkg.sv cbm_seq.sv seq_iso.sv --top seq_iso -G NumInputs=2 -G NumChannels=2 -G Disturbed=1
prep -top seq_iso
async2sync

[files]
rtl/common/cbm_pkg.sv
rtl/chz/cbm_chz_pkg.sv
rtl/common/cbm_assert.svh
rtl/demod/cbm_seq.sv
dv/front/formal/seq_iso.sv
