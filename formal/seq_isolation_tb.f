+incdir+rtl/common
rtl/common/cbm_pkg.sv
rtl/chz/cbm_chz_pkg.sv
rtl/demod/cbm_seq.sv
formal/cbm_seq_isolation.sv
formal/tb_seq_isolation.sv
