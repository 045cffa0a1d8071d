+incdir+rtl/common
rtl/common/cbm_pkg.sv
rtl/common/cbm_mul_pipe.sv
rtl/common/cbm_ram_sp.sv
rtl/common/cbm_ram_macro.sv
rtl/models/cbm_fakeram_model.sv
rtl/models/fakeram7_64x256.sv
rtl/models/fakeram7_256x32.sv
rtl/models/fakeram7_2048x39.sv
rtl/demod/cbm_framesync.sv
rtl/time/cbm_toa.sv
rtl/time/cbm_epoch_arith.sv
rtl/time/cbm_epoch.sv
dv/common/cbm_tx_format.sv
dv/common/cbm_tb_pkg.sv
dv/common/cbm_tb_clock.sv
dv/common/cbm_tb_checker.sv
dv/frame/frame_tb.sv
