+incdir+rtl/common
rtl/common/cbm_pkg.sv
rtl/time/cbm_nco_pkg.sv
rtl/common/cbm_mul_pipe.sv
rtl/time/cbm_edge.sv
rtl/time/cbm_nco.sv
dv/nco/tb_nco.sv
