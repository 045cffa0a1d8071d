TESTS += nco_edges
nco_edges_CMD = $(call sim_cmd,dv/nco/nco_tb.f,tb_nco,1,)

TESTS += nco_random_2
nco_random_2_CMD = $(call sim_cmd,dv/nco/nco_tb.f,tb_nco,2,+random)

TESTS += nco_random_3
nco_random_3_CMD = $(call sim_cmd,dv/nco/nco_tb.f,tb_nco,3,+random)

TESTS += nco_random_state
nco_random_state_CMD = $(call sim_cmd_random,dv/nco/nco_tb.f,tb_nco,4,,cbm_nco)

# power-up state of the NCO, one clock edge before the reset
TESTS += nco_start_live_5
nco_start_live_5_CMD = $(call sim_cmd_random,dv/nco/nco_tb.f,tb_nco,5,+start_live,cbm_nco)

TESTS += nco_start_live_6
nco_start_live_6_CMD = $(call sim_cmd_random,dv/nco/nco_tb.f,tb_nco,6,+start_live,cbm_nco)

TESTS += nco_load_jam
nco_load_jam_CMD = $(call sim_cmd,dv/nco/nco_tb.f,tb_nco,7,+load_jam)

TESTS += nco_step_edge
nco_step_edge_CMD = $(call sim_cmd,dv/nco/nco_tb.f,tb_nco,8,+step_edge)

TESTS += nco_inc_scale
nco_inc_scale_CMD = $(call sim_cmd,dv/nco/nco_tb.f,tb_nco,9,+inc_scale)

TESTS += nco_sec_wrap
nco_sec_wrap_CMD = $(call sim_cmd,dv/nco/nco_tb.f,tb_nco,10,+sec_wrap)
