+incdir+rtl/common
rtl/common/cbm_pkg.sv
rtl/chz/cbm_chz_pkg.sv
rtl/demod/cbm_seq.sv
dv/front/seq_model.sv
dv/front/seq_tb.sv
