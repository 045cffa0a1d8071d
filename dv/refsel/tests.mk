# epoch numbers, pairs, offsets and outliers of the selector's marker checks
TESTS += refsel_markers
refsel_markers_CMD = $(call sim_cmd,dv/refsel/refsel_tb.f,tb_refsel,1,+CASE=markers)

# a start-of-second marker with a nonzero index before the jam
TESTS += refsel_sos_index
refsel_sos_index_CMD = $(call sim_cmd,dv/refsel/refsel_tb.f,tb_refsel,2,+CASE=sos_index)
