+incdir+rtl/common
rtl/common/cbm_pkg.sv
dv/common/cbm_apb_master.sv
dv/common/cbm_axis_sink.sv
dv/common/cbm_pps_capture.sv
dv/sys/tb_agents.sv
