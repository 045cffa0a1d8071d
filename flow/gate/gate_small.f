+incdir+../../rtl/common
+incdir+../../dv/sys
../../rtl/common/cbm_pkg.sv
../../rtl/time/cbm_nco_pkg.sv
../../rtl/regs/cbm_regs_map_pkg.sv
cbm_top_netlist.sv
../../rtl/models/cbm_fakeram_model.sv
../../rtl/models/fakeram7_64x256.sv
../../rtl/models/fakeram7_256x32.sv
../../rtl/models/fakeram7_2048x39.sv
