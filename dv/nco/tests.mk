TESTS += nco_edges
nco_edges_CMD = $(call sim_cmd,dv/nco/nco_tb.f,tb_nco,1,)
