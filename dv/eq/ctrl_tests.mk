# equalizer control through the register map: acquisition with the equalizer on from reset,
# isolation between channels, resets, races with a pending block update, commits at frame
# phases, a forced false start, refused accesses and the gain and delay flags
EQ_CTRL_TB := dv/rx/rx_tb.f

# on and adapting before the channels are enabled, 6 dB, the echo 0.1 at 1 us on every carrier;
# the seeds are those of the acquisition runs without the equalizer
TESTS += eq_acq_1m25 eq_acq_2m5 eq_acq_5m
eq_acq_1m25_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx,2,+CASE=eq_acquisition +seed=2 +esn0=6 +rate=1250000 +epochs=6 +watchdog=1500000)
eq_acq_2m5_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx,3,+CASE=eq_acquisition +seed=3 +esn0=6 +rate=2500000 +epochs=6 +watchdog=800000)
eq_acq_5m_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx,4,+CASE=eq_acquisition +seed=4 +esn0=6 +rate=5000000 +epochs=6 +watchdog=350000)

TESTS += eq_large_acq_1m25 eq_large_acq_2m5 eq_large_acq_5m
eq_large_acq_1m25_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx_large,24,+CASE=eq_acquisition +seed=24 +esn0=6 +rate=1250000 +epochs=6 +watchdog=2000000)
eq_large_acq_2m5_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx_large,25,+CASE=eq_acquisition +seed=25 +esn0=6 +rate=2500000 +epochs=6 +watchdog=800000)
eq_large_acq_5m_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx_large,26,+CASE=eq_acquisition +seed=26 +esn0=6 +rate=5000000 +epochs=6 +watchdog=500000)

# steps 1, 2 and 3 against steps 4 in the twin block, long enough for a track at 5 MBd
TESTS += eq_acq_step1
eq_acq_step1_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx_twin,3,+CASE=eq_acquisition +seed=3 +esn0=12 +rate=5000000 +epochs=12 +steps_low +watchdog=500000)

# two blocks on the same samples, alike on channel 0 only, the others on other carriers and
# echoes, cleared, reset, written and retuned in the second block
TESTS += eq_isolation eq_large_isolation
eq_isolation_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx_twin,9,+CASE=eq_isolation +seed=9 +esn0=12 +rate=5000000 +epochs=16 +watchdog=800000)
eq_large_isolation_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx_large_twin,27,+CASE=eq_isolation +seed=27 +esn0=12 +rate=5000000 +epochs=16 +watchdog=800000)

# channel 0 reset, retuned, its carrier removed, or the block reset, while it tracks and while
# it searches
EQ_RESET_KINDS := channel retune lockloss block
define eq_reset_run
TESTS += eq_reset_$(1) eq_reset_$(1)_search
eq_reset_$(1)_CMD = $$(call sim_cmd,$$(EQ_CTRL_TB),tb_rx,7,+CASE=eq_reset +reset=$(1) +when=track +seed=7 +esn0=12 +rate=5000000 +watchdog=500000)
eq_reset_$(1)_search_CMD = $$(call sim_cmd,$$(EQ_CTRL_TB),tb_rx,8,+CASE=eq_reset +reset=$(1) +when=search +seed=8 +esn0=12 +rate=5000000 +watchdog=400000)
endef
$(foreach k,$(EQ_RESET_KINDS),$(eval $(call eq_reset_run,$(k))))

# every channel of the large build meets the event at its own share of a block while its
# update is pending, against the model
EQ_RACE_KINDS := reset retune lockloss clear write
define eq_race_run
TESTS += eq_race_$(1)
eq_race_$(1)_CMD = $$(call sim_cmd,$$(EQ_CTRL_TB),tb_rx_large,14,+CASE=eq_race +race=$(1) +seed=14 +esn0=15 +rate=5000000 +watchdog=900000)
endef
$(foreach k,$(EQ_RACE_KINDS),$(eval $(call eq_race_run,$(k))))

# the equalizer switched on and off by commits at eight symbols of an epoch
TESTS += eq_commit
eq_commit_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx_large,15,+CASE=eq_commit +seed=15 +esn0=15 +rate=5000000 +watchdog=650000)

# a track written on a clean channel decays back to no echo
TESTS += eq_false_start
eq_false_start_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx,16,+CASE=eq_false_start +seed=16 +esn0=20 +rate=5000000 +watchdog=600000)

# refused table and estimate writes, the gain at its range and the delay at its upper limit
TESTS += eq_saturation
eq_saturation_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx,31,+CASE=eq_saturation +seed=31 +esn0=15 +rate=5000000 +watchdog=300000)
