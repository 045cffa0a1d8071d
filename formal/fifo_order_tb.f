+incdir+rtl/common
rtl/common/cbm_fifo.sv
formal/cbm_fifo_order.sv
formal/tb_fifo_order.sv
