+incdir+common
common/cbm_pkg.sv
common/cbm_rst_sync.sv
common/cbm_fifo.sv
common/cbm_ram_sp.sv
common/cbm_ram_macro.sv
