+incdir+rtl/common
rtl/common/cbm_pkg.sv
rtl/common/cbm_mul_pipe.sv
rtl/demod/cbm_framesync.sv
dv/common/cbm_tx_format.sv
dv/common/cbm_tb_pkg.sv
dv/common/cbm_tb_clock.sv
dv/common/cbm_tb_checker.sv
dv/frame/framesync_edge_tb.sv
