+incdir+rtl/common
+incdir+dv/rx
-F rtl/cbm_large.f
-F rtl/cbm_models.f
dv/common/cbm_apb_master.sv
dv/common/cbm_axis_sink.sv
dv/common/cbm_tx_format.sv
dv/common/cbm_tx_model.sv
dv/common/cbm_adc_model.sv
dv/common/cbm_eq_model.sv
dv/common/cbm_refmodel.sv
dv/rx/cbm_rx_pkg.sv
dv/rx/tb_rx.sv
dv/rx/tb_rx_large.sv
dv/rx/tb_rx_twin.sv
dv/rx/tb_rx_large_twin.sv
