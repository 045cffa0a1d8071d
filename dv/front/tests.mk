TESTS += front_seq
front_seq_CMD = $(call sim_cmd,dv/front/seq_tb.f,tb_seq,1,+seed=1)
