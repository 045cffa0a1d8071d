# matched filter against its formula: rounding steps, reset tokens, absent channel windows
TESTS += kill_mf
kill_mf_CMD = $(call sim_cmd,dv/kill/mf_kill_tb.f,tb_mf_kill,1,+seed=1)
