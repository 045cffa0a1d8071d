+incdir+rtl/common
rtl/common/cbm_pkg.sv
rtl/common/cbm_mul_pipe.sv
rtl/demod/cbm_mf.sv
dv/common/cbm_tb_clock.sv
dv/common/cbm_tb_checker.sv
dv/kill/tb_mf_kill.sv
