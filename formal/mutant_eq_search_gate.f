--library gate
gate/cbm_eq_engine_search.sv
