+incdir+rtl/common
rtl/common/cbm_pkg.sv
dv/common/cbm_tx_format.sv
dv/common/cbm_tx_model.sv
dv/common/cbm_adc_model.sv
dv/common/cbm_eq_model.sv
dv/common/cbm_refmodel.sv
dv/rx/tb_refmodel.sv
