[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -I. -C mutant_eq_search_gate.f cbm_pkg.sv cbm_eq_pkg.sv cbm_eq_engine_search.sv mutant_eq_search.sv --top cbm_mutant_eq_search_config
prep -top cbm_mutant_eq_search
async2sync

[files]
rtl/common/cbm_assert.svh
rtl/common/cbm_pkg.sv
rtl/demod/cbm_eq_pkg.sv
rtl/demod/cbm_eq_engine_search.sv
gate/cbm_eq_engine_search.sv rtl/demod/cbm_eq_engine_search.sv
formal/mutant_eq_search.sv
formal/mutant_eq_search_gate.f
