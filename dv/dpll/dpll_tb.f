+incdir+rtl/common
rtl/common/cbm_pkg.sv
rtl/time/cbm_nco_pkg.sv
rtl/time/cbm_dpll.sv
dv/dpll/tb_dpll.sv
