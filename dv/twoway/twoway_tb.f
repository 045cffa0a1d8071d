-F rtl/cbm_small.f
-F rtl/cbm_models.f
+incdir+rtl/common
dv/common/cbm_tx_format.sv
dv/common/cbm_tx_model.sv
dv/common/cbm_tx_ref.sv
dv/common/cbm_adc_model.sv
dv/common/cbm_eq_model.sv
dv/common/cbm_refmodel.sv
dv/common/cbm_apb_master.sv
dv/common/cbm_axis_sink.sv
dv/sys/cbm_sys_regs_pkg.sv
dv/twoway/cbm_cable_pkg.sv
dv/twoway/tb_twoway.sv
