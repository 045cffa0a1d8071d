+incdir+rtl/common
rtl/common/cbm_pkg.sv
rtl/demod/cbm_norm_pkg.sv
rtl/demod/cbm_timing_pkg.sv
rtl/common/cbm_add_pipe.sv
rtl/demod/cbm_timing_interp.sv
rtl/demod/cbm_timing_detector.sv
rtl/demod/cbm_timing_lock.sv
rtl/demod/cbm_timing_filter.sv
rtl/demod/cbm_timing.sv
rtl/demod/cbm_carrier_detect.sv
rtl/demod/cbm_carrier_lock.sv
rtl/demod/cbm_carrier_loop.sv
rtl/demod/cbm_carrier.sv
dv/loops/loops_channel.sv
dv/loops/tb_loops.sv
