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
