-F rtl/cbm_small.f
-F rtl/cbm_models.f
+incdir+rtl/common
+incdir+dv/regs
dv/common/cbm_apb_master.sv
dv/common/cbm_axis_sink.sv
dv/common/cbm_tb_regs_pkg.sv
dv/common/cbm_tb_checker.sv
dv/common/cbm_eq_model.sv
dv/regs/tb_regs_top.sv
