[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -I. -C mutant_toa_gate.f --blackboxed-module fakeram7_256x32 cbm_pkg.sv cbm_ram_sp.sv cbm_ram_macro.sv cbm_fakeram_model.sv fakeram7_256x32.sv cbm_toa.sv mutant_toa.sv --top cbm_mutant_toa_config -G NumChannels=2
hierarchy -top cbm_mutant_toa
delete t:fakeram7_256x32
prep -top cbm_mutant_toa
async2sync

[files]
rtl/common/cbm_assert.svh
rtl/common/cbm_pkg.sv
rtl/common/cbm_ram_sp.sv
rtl/common/cbm_ram_macro.sv
rtl/models/cbm_fakeram_model.sv
rtl/models/fakeram7_256x32.sv
rtl/time/cbm_toa.sv
gate/cbm_toa.sv rtl/time/cbm_toa.sv
formal/mutant_toa.sv
formal/mutant_toa_gate.f
