+incdir+rtl/common
+incdir+dv/eq
rtl/common/cbm_pkg.sv
rtl/common/cbm_mul_pipe.sv
rtl/common/cbm_add_pipe.sv
rtl/demod/cbm_eq_pkg.sv
rtl/demod/cbm_eq_control.sv
rtl/demod/cbm_eq_history.sv
rtl/demod/cbm_eq_filter.sv
rtl/demod/cbm_eq_taps.sv
rtl/demod/cbm_eq.sv
dv/common/cbm_tb_pkg.sv
dv/common/cbm_tb_clock.sv
dv/common/cbm_tb_checker.sv
dv/common/cbm_eq_model.sv
dv/eq/tb_eq.sv
dv/eq/tb_eq_8.sv
