+incdir+rtl/common
rtl/common/cbm_pkg.sv
rtl/common/cbm_ram_sp.sv
rtl/common/cbm_ram_macro.sv
rtl/models/cbm_fakeram_model.sv
rtl/models/fakeram7_64x256.sv
rtl/models/fakeram7_256x32.sv
rtl/models/fakeram7_2048x39.sv
rtl/time/cbm_toa.sv
dv/common/cbm_tb_clock.sv
dv/common/cbm_tb_checker.sv
dv/frame/toa_window_tb.sv
