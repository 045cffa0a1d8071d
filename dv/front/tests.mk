TESTS += front_seq front_seq_random
front_seq_CMD = $(call sim_cmd,dv/front/seq_tb.f,tb_seq,1,+seed=1)
front_seq_random_CMD = $(call sim_cmd_random,dv/front/seq_tb.f,tb_seq,3,+seed=3,cbm_seq)

TESTS += front_sfdr
front_sfdr_CMD = mkdir -p $(BUILD)/front && \
  $(call sim_cmd,dv/front/sfdr_tb.f,tb_sfdr,1,+dump=$(BUILD)/front/sfdr.txt) && \
  $(PYTHON) dv/front/sfdr_check.py $(BUILD)/front/sfdr.txt

.PHONY: front-sweep
front-sweep:
	$(PYTHON) dv/front/sweep_front.py

# isolation of one channel's reset and retune, proved on two sequencers side by side
.PHONY: front-formal
front-formal:
	mkdir -p $(BUILD)/formal
	sby -f --prefix $(BUILD)/formal/seq_iso dv/front/formal/seq_iso.sby small large

# mixer and matched filter against a model of their arithmetic, with overdriven channels
TESTS += front_demod
front_demod_CMD = $(call sim_cmd,dv/front/demod_tb.f,tb_demod,1,+seed=1)

# the first input frame starting 22 and 23 cycles late; the output grid still follows the shared frame counter
TESTS += front_seq_offset
front_seq_offset_CMD = $(call sim_cmd,dv/front/seq_tb.f,tb_seq,1,+seed=1 +start_delay=22) && \
  $(call sim_cmd,dv/front/seq_tb.f,tb_seq,2,+seed=2 +start_delay=23)
