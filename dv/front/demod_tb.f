+incdir+rtl/common
rtl/common/cbm_pkg.sv
rtl/common/cbm_mul_pipe.sv
rtl/demod/cbm_sincos_pkg.sv
rtl/demod/cbm_sincos.sv
rtl/demod/cbm_mixer.sv
rtl/demod/cbm_mf.sv
dv/common/cbm_tb_pkg.sv
dv/common/cbm_tb_clock.sv
dv/common/cbm_tb_checker.sv
dv/front/demod_tb.sv
