[tasks]
sequencer
mixer
miter

[options]
mode prove
sequencer: depth 2
mixer: depth 2
miter: depth 3

[engines]
sequencer: abc pdr
mixer: abc pdr
miter: smtbmc bitwuzla

[script]
sequencer: read_slang -DSYNTHESIS -DFORMAL -I. cbm_pkg.sv cbm_chz_pkg.sv cbm_chz_twiddle_pkg.sv cbm_seq.sv mutant_mf_seq.sv --top cbm_mutant_mf_seq -G NumInputs=1 -G NumChannels=2
sequencer: prep -top cbm_mutant_mf_seq
mixer: read_slang -DSYNTHESIS -DFORMAL -I. cbm_pkg.sv cbm_sincos_pkg.sv cbm_mul_pipe.sv cbm_sincos.sv cbm_mixer.sv mutant_mf_mixer.sv --top cbm_mutant_mf_mixer -G NumChannels=2
mixer: prep -top cbm_mutant_mf_mixer
miter: read_slang -DSYNTHESIS -DFORMAL -I. -C mutant_mf_gate.f --blackboxed-module cbm_mul_pipe cbm_pkg.sv cbm_mul_pipe.sv cbm_mf.sv mutant_mf.sv --top cbm_mutant_mf_config -G NumChannels=2
miter: hierarchy -top cbm_mutant_mf
miter: delete t:cbm_mul_pipe
miter: prep -top cbm_mutant_mf
async2sync

[files]
rtl/common/cbm_assert.svh
rtl/common/cbm_pkg.sv
rtl/common/cbm_mul_pipe.sv
rtl/chz/cbm_chz_pkg.sv
rtl/chz/cbm_chz_twiddle_pkg.sv
rtl/demod/cbm_seq.sv
rtl/demod/cbm_sincos_pkg.sv
rtl/demod/cbm_sincos.sv
rtl/demod/cbm_mixer.sv
rtl/demod/cbm_mf.sv
gate/cbm_mf.sv rtl/demod/cbm_mf.sv
formal/mutant_mf_seq.sv
formal/mutant_mf_mixer.sv
formal/mutant_mf.sv
formal/mutant_mf_gate.f
