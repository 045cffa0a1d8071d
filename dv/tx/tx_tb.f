-f dv/tx/tx_rtl.f
dv/common/cbm_tx_format.sv
dv/common/cbm_tb_clock.sv
dv/common/cbm_tb_checker.sv
dv/tx/tx_tb.sv
