-F cbm_core.f
top/cbm_top_large.sv
