+incdir+rtl/common
rtl/common/cbm_pkg.sv
rtl/time/cbm_nco_pkg.sv
rtl/time/cbm_refsel_pkg.sv
rtl/time/cbm_refsel_quality.sv
rtl/time/cbm_refsel_marker.sv
rtl/time/cbm_refsel_rank.sv
rtl/time/cbm_refsel.sv
+incdir+dv/refsel
dv/common/cbm_tb_clock.sv
dv/common/cbm_tb_checker.sv
dv/refsel/tb_refsel.sv
