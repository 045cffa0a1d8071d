TESTS += sys_agents
sys_agents_CMD = $(call sim_cmd,dv/sys/agents_tb.f,tb_agents,1,)
