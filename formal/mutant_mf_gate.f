--library gate
gate/cbm_mf.sv
