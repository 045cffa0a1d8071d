[tasks]
depth8
depth5

[options]
mode prove

[engines]
abc pdr

[script]
depth8: read_slang -DSYNTHESIS -DFORMAL -I. cbm_fifo.sv cbm_fifo_order.sv --top cbm_fifo_order -G Depth=8 -G Width=4
depth5: read_slang -DSYNTHESIS -DFORMAL -I. cbm_fifo.sv cbm_fifo_order.sv --top cbm_fifo_order -G Depth=5 -G Width=4
prep -top cbm_fifo_order
async2sync

[files]
rtl/common/cbm_assert.svh
rtl/common/cbm_fifo.sv
formal/cbm_fifo_order.sv
