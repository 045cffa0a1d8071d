+incdir+rtl/common
rtl/demod/cbm_sincos_pkg.sv
rtl/demod/cbm_sincos.sv
dv/common/cbm_tb_clock.sv
dv/common/cbm_tb_checker.sv
dv/front/sfdr_tb.sv
