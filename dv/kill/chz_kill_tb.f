+incdir+rtl/common
rtl/common/cbm_pkg.sv
rtl/chz/cbm_chz_pkg.sv
rtl/chz/cbm_chz_twiddle_pkg.sv
rtl/models/cbm_fakeram_model.sv
rtl/models/fakeram7_64x256.sv
rtl/models/fakeram7_256x32.sv
rtl/models/fakeram7_2048x39.sv
rtl/common/cbm_ram_macro.sv
rtl/common/cbm_ram_sp.sv
rtl/common/cbm_mul_pipe.sv
rtl/chz/cbm_chz_round.sv
rtl/chz/cbm_chz_twiddle.sv
rtl/chz/cbm_chz_frame.sv
rtl/chz/cbm_chz_input.sv
rtl/chz/cbm_chz_hist.sv
rtl/chz/cbm_chz_coef.sv
rtl/chz/cbm_chz_window.sv
rtl/chz/cbm_chz_cmul.sv
rtl/chz/cbm_chz_sdf.sv
rtl/chz/cbm_chz_fft.sv
rtl/chz/cbm_chz.sv
dv/common/cbm_tb_clock.sv
dv/common/cbm_tb_checker.sv
dv/kill/tb_chz_kill.sv
