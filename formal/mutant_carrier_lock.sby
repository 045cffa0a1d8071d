[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -I. -C mutant_carrier_lock_gate.f cbm_pkg.sv cbm_carrier_lock.sv mutant_carrier_lock.sv --top cbm_mutant_carrier_lock_config
prep -top cbm_mutant_carrier_lock
async2sync

[files]
rtl/common/cbm_assert.svh
rtl/common/cbm_pkg.sv
rtl/demod/cbm_carrier_lock.sv
gate/cbm_carrier_lock.sv rtl/demod/cbm_carrier_lock.sv
formal/mutant_carrier_lock.sv
formal/mutant_carrier_lock_gate.f
