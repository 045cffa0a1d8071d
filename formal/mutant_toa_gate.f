--library gate
gate/cbm_toa.sv
