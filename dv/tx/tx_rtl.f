+incdir+rtl/common
rtl/common/cbm_pkg.sv
rtl/demod/cbm_sincos_pkg.sv
rtl/tx/cbm_tx_interp_pkg.sv
rtl/tx/cbm_tx_pkg.sv
rtl/common/cbm_mul_pipe.sv
rtl/common/cbm_ram_sp.sv
rtl/common/cbm_ram_macro.sv
rtl/models/cbm_fakeram_model.sv
rtl/models/fakeram7_64x256.sv
rtl/models/fakeram7_256x32.sv
rtl/models/fakeram7_2048x39.sv
rtl/demod/cbm_sincos.sv
rtl/tx/cbm_tx_frame.sv
rtl/tx/cbm_tx_shape.sv
rtl/tx/cbm_tx_interp.sv
rtl/tx/cbm_tx_mix.sv
rtl/tx/cbm_tx.sv
