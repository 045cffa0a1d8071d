+incdir+rtl/common
rtl/common/cbm_pkg.sv
rtl/common/cbm_mul_pipe.sv
rtl/demod/cbm_framesync.sv
dv/frame/framesync_edge_tb.sv
