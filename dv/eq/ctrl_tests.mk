# equalizer control through the register map: acquisition with the equalizer on from reset,
# isolation between channels, resets and lock loss, tap errors and saturation
EQ_CTRL_TB := dv/rx/rx_tb.f

# on and adapting before the channels are enabled, 6 dB, the echo 0.1 at 1 us on every carrier;
# the seeds are those of the acquisition runs without the equalizer
TESTS += eq_acq_1m25 eq_acq_2m5 eq_acq_5m
eq_acq_1m25_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx,2,+CASE=eq_acquisition +seed=2 +esn0=6 +rate=1250000 +epochs=6)
eq_acq_2m5_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx,3,+CASE=eq_acquisition +seed=3 +esn0=6 +rate=2500000 +epochs=6)
eq_acq_5m_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx,4,+CASE=eq_acquisition +seed=4 +esn0=6 +rate=5000000 +epochs=6)

TESTS += eq_large_acq_1m25 eq_large_acq_2m5 eq_large_acq_5m
eq_large_acq_1m25_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx_large,24,+CASE=eq_acquisition +seed=24 +esn0=6 +rate=1250000 +epochs=6)
eq_large_acq_2m5_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx_large,25,+CASE=eq_acquisition +seed=25 +esn0=6 +rate=2500000 +epochs=6)
eq_large_acq_5m_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx_large,26,+CASE=eq_acquisition +seed=26 +esn0=6 +rate=5000000 +epochs=6)

# two blocks on the same samples, alike on channel 0 only, the others on other carriers and
# echoes with their equalizers cleared, reset and written in the second block
TESTS += eq_isolation eq_large_isolation
eq_isolation_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx_twin,9,+CASE=eq_isolation +seed=9 +esn0=12 +epochs=8)
eq_large_isolation_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx_large_twin,27,+CASE=eq_isolation +seed=27 +esn0=12 +epochs=8)

# channel 0 reset, retuned, its carrier removed, or the block reset, while it adapts
TESTS += eq_reset_channel eq_reset_retune eq_reset_lockloss eq_reset_block
eq_reset_channel_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx,7,+CASE=eq_reset +reset=channel +seed=7 +esn0=12)
eq_reset_retune_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx,8,+CASE=eq_reset +reset=retune +seed=8 +esn0=12)
eq_reset_lockloss_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx,7,+CASE=eq_reset +reset=lockloss +seed=7 +esn0=12)
eq_reset_block_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx,7,+CASE=eq_reset +reset=block +seed=7 +esn0=12)

# tap writes against ADAPT, then taps near the top of their range adapted on a locked channel
TESTS += eq_saturation
eq_saturation_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx,31,+CASE=eq_saturation +seed=31 +esn0=15 +epochs=6)

# a step below 4 acts as 4, which the model's taps confirm
TESTS += eq_acq_step1
eq_acq_step1_CMD = $(call sim_cmd,$(EQ_CTRL_TB),tb_rx,3,+CASE=eq_acquisition +seed=3 +esn0=6 +rate=2500000 +epochs=6 +eq_step=1)
