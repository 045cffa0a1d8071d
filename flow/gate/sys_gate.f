-F gate_small.f
../../dv/common/cbm_tx_format.sv
../../dv/common/cbm_tx_model.sv
../../dv/common/cbm_adc_model.sv
../../dv/common/cbm_apb_master.sv
../../dv/common/cbm_axis_sink.sv
../../dv/common/cbm_pps_capture.sv
../../dv/common/cbm_eq_model.sv
../../dv/sys/cbm_sys_regs_pkg.sv
../../dv/sys/cbm_sys_tx_pkg.sv
../../dv/sys/tb_sys.sv
