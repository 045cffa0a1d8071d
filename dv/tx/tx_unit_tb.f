-f dv/tx/tx_rtl.f
+incdir+dv/tx
dv/common/cbm_tx_format.sv
dv/common/cbm_tx_ref.sv
dv/common/cbm_tb_clock.sv
dv/common/cbm_tb_checker.sv
dv/tx/tb_tx_probe.sv
dv/tx/tb_tx_unit.sv
