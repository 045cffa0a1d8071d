+incdir+rtl/common
+incdir+dv/eq
rtl/common/cbm_pkg.sv
rtl/common/cbm_mul_pipe.sv
rtl/common/cbm_add_pipe.sv
rtl/common/cbm_fifo.sv
rtl/common/cbm_ram_sp.sv
rtl/common/cbm_ram_macro.sv
rtl/models/cbm_fakeram_model.sv
rtl/models/fakeram7_64x256.sv
rtl/models/fakeram7_256x32.sv
rtl/models/fakeram7_2048x39.sv
rtl/demod/cbm_eq_pkg.sv
rtl/demod/cbm_eq_control.sv
rtl/demod/cbm_eq_estimate.sv
rtl/demod/cbm_eq_history.sv
rtl/demod/cbm_eq_sum.sv
rtl/demod/cbm_eq_taps.sv
rtl/demod/cbm_eq_table.sv
rtl/demod/cbm_eq_engine_queue.sv
rtl/demod/cbm_eq_engine_mul.sv
rtl/demod/cbm_eq_engine_sums.sv
rtl/demod/cbm_eq_engine_update.sv
rtl/demod/cbm_eq_engine_search.sv
rtl/demod/cbm_eq_engine_form.sv
rtl/demod/cbm_eq_engine_result.sv
rtl/demod/cbm_eq_engine.sv
rtl/demod/cbm_eq.sv
dv/common/cbm_tb_pkg.sv
dv/common/cbm_tb_clock.sv
dv/common/cbm_tb_checker.sv
dv/common/cbm_eq_model.sv
dv/eq/tb_eq.sv
dv/eq/tb_eq_8.sv
