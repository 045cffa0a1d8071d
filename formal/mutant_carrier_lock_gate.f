--library gate
gate/cbm_carrier_lock.sv
