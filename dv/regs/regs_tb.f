+incdir+rtl/common
rtl/common/cbm_pkg.sv
rtl/common/cbm_fifo.sv
rtl/time/cbm_nco_pkg.sv
rtl/regs/cbm_regs_map_pkg.sv
rtl/regs/cbm_regs_counter.sv
rtl/regs/cbm_regs_shadow.sv
rtl/regs/cbm_regs_status.sv
rtl/regs/cbm_regs.sv
rtl/regs/cbm_record.sv
dv/common/cbm_tb_regs_pkg.sv
dv/common/cbm_tb_checker.sv
dv/regs/tb_regs.sv
