chz_sim = $(call sim_cmd,dv/chz/chz_tb.f,tb_chz,$(1),+CASE=$(2) $(3))

TESTS += chz_tone_fs
chz_tone_fs_CMD = $(call chz_sim,1,tone_fs)

TESTS += chz_tone_m40
chz_tone_m40_CMD = $(call chz_sim,2,tone_m40)

# the noise run is also replayed through the bit-level model used by the word-length sweep
TESTS += chz_noise
chz_noise_CMD = mkdir -p $(BUILD)/chz && \
  $(call chz_sim,3,noise,+BINDUMP=$(BUILD)/chz/noise_bits.txt) && \
  $(PYTHON) dv/chz/check_bitexact.py --dump $(BUILD)/chz/noise_bits.txt --coef dv/chz/cases/prototype.hex

TESTS += chz_sweep
chz_sweep_CMD = mkdir -p $(BUILD)/chz && \
  $(call chz_sim,4,sweep,+DUMP=$(BUILD)/chz/sweep.txt) && \
  $(PYTHON) dv/chz/check_response.py --dump $(BUILD)/chz/sweep.txt --coef dv/chz/cases/prototype.hex

TESTS += chz_saturation
chz_saturation_CMD = $(call chz_sim,5,saturation)

TESTS += chz_events
chz_events_CMD = $(call chz_sim,6,events)

TESTS += chz_ram
chz_ram_CMD = $(call chz_sim,7,ram)

TESTS += chz_soft_reset
chz_soft_reset_CMD = $(call chz_sim,8,soft_reset)

# the block reset over one rising edge in traffic, with the assertions on
TESTS += chz_reset_edge
chz_reset_edge_CMD = $(call chz_sim,11,reset_edge)

# same cases with every register of the channelizer started from random values
TESTS += chz_ram_random_start
chz_ram_random_start_CMD = $(call sim_cmd_random,dv/chz/chz_tb.f,tb_chz,9,+CASE=ram,cbm_chz)

TESTS += chz_soft_reset_random_start
chz_soft_reset_random_start_CMD = $(call sim_cmd_random,dv/chz/chz_tb.f,tb_chz,10,+CASE=soft_reset,cbm_chz)

CHZ_ACCURACY := chz_tone_fs chz_tone_m40 chz_noise

# per-bin added error against the adc quantization noise
.PHONY: chz-report chz-sweep
chz-report:
	@$(MAKE) --no-print-directory $(addprefix test-,$(CHZ_ACCURACY)) > /dev/null || true
	@for test in $(CHZ_ACCURACY); do \
	  grep -h "^accuracy\|^bin " $(BUILD)/logs/$$test.log || echo "$$test: no result"; \
	done
	@for test in $(CHZ_ACCURACY); do \
	  test "$$(cat $(BUILD)/logs/$$test.rc 2>/dev/null)" = 0 || { echo "$$test failed"; exit 1; }; \
	done

# word-length sweep of every channelizer multiplier on the fixed-point model
chz-sweep:
	$(PYTHON) dv/chz/wordlength_sweep.py

# delay of every used bin on the bit-level model, at the tests' dc shift and at the reset value
TESTS += chz_group_delay
chz_group_delay_CMD = $(PYTHON) dv/chz/check_group_delay.py --coef dv/chz/cases/prototype.hex --dc-shift 10 && \
  $(PYTHON) dv/chz/check_group_delay.py --coef dv/chz/cases/prototype.hex --dc-shift 16
