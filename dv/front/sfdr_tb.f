+incdir+rtl/common
rtl/demod/cbm_sincos_pkg.sv
rtl/demod/cbm_sincos.sv
dv/front/sfdr_tb.sv
