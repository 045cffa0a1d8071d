RX_TB := dv/rx/rx_tb.f
RX_TOA_SEEDS := 1 2 3 4 5 6 7 8
RX_TOA_POINTS := 10 20
RX_TOA_EPOCHS := 25
RX_TOA_RUNS := $(foreach p,$(RX_TOA_POINTS),$(foreach s,$(RX_TOA_SEEDS),rx_toa_$(p)db_s$(s)))

TESTS += rx_model
rx_model_CMD = $(call sim_cmd,dv/rx/refmodel_tb.f,tb_refmodel,1,+seed=1 +esn0=15 +epochs=8)

TESTS += rx_frames
rx_frames_CMD = $(call sim_cmd,$(RX_TB),tb_rx,1,+CASE=frames +seed=1 +esn0=15 +epochs=8 +drops=8 +watchdog=700000)

TESTS += rx_acq_1m25
rx_acq_1m25_CMD = $(call sim_cmd,$(RX_TB),tb_rx,2,+CASE=frames +seed=2 +esn0=6 +rate=1250000 +epochs=6 +watchdog=1200000)

TESTS += rx_acq_2m5
rx_acq_2m5_CMD = $(call sim_cmd,$(RX_TB),tb_rx,3,+CASE=frames +seed=3 +esn0=6 +rate=2500000 +epochs=6 +watchdog=600000)

TESTS += rx_acq_5m
rx_acq_5m_CMD = $(call sim_cmd,$(RX_TB),tb_rx,4,+CASE=frames +seed=4 +esn0=6 +rate=5000000 +epochs=6 +watchdog=300000)

# each run acquires on its own and measures RX_TOA_EPOCHS epochs on both channels
define rx_toa_run
TESTS += rx_toa_$(1)db_s$(2)
rx_toa_$(1)db_s$(2)_CMD = mkdir -p $$(BUILD)/rx && $$(call sim_cmd,$$(RX_TB),tb_rx,$(2),+CASE=toa +seed=$(2) +esn0=$(1) +noise=0.0611 +measure=$$(RX_TOA_EPOCHS) +watchdog=2500000 +out=$$(BUILD)/rx/toa_$(1)db_s$(2).txt)
endef
$(foreach p,$(RX_TOA_POINTS),$(foreach s,$(RX_TOA_SEEDS),$(eval $(call rx_toa_run,$(p),$(s)))))

TESTS += rx_toa_target
rx_toa_target_CMD = $(PYTHON) dv/rx/toa_target.py --channels 2 --epochs 200 --ratio 1.25 --report $(BUILD)/rx/toa_target.txt \
  $(foreach p,$(RX_TOA_POINTS),$(foreach s,$(RX_TOA_SEEDS),$(BUILD)/rx/toa_$(p)db_s$(s).txt))
$(BUILD)/logs/rx_toa_target.log: $(addprefix $(BUILD)/logs/,$(addsuffix .log,$(RX_TOA_RUNS)))

# the same measurement on the eight channels of the large build
RX_TOA_LARGE_RUNS := $(foreach p,$(RX_TOA_POINTS),$(foreach s,$(RX_TOA_SEEDS),rx_toa_large_$(p)db_s$(s)))

define rx_toa_large_run
TESTS += rx_toa_large_$(1)db_s$(2)
rx_toa_large_$(1)db_s$(2)_CMD = mkdir -p $$(BUILD)/rx && $$(call sim_cmd,$$(RX_TB),tb_rx_large,$(2),+CASE=toa +seed=$(2) +esn0=$(1) +noise=0.0611 +measure=$$(RX_TOA_EPOCHS) +watchdog=2500000 +out=$$(BUILD)/rx/toa_large_$(1)db_s$(2).txt)
endef
$(foreach p,$(RX_TOA_POINTS),$(foreach s,$(RX_TOA_SEEDS),$(eval $(call rx_toa_large_run,$(p),$(s)))))

TESTS += rx_toa_large_target
rx_toa_large_target_CMD = $(PYTHON) dv/rx/toa_target.py --channels 8 --epochs 200 --ratio 1.25 --report $(BUILD)/rx/toa_large_target.txt \
  $(foreach p,$(RX_TOA_POINTS),$(foreach s,$(RX_TOA_SEEDS),$(BUILD)/rx/toa_large_$(p)db_s$(s).txt))
$(BUILD)/logs/rx_toa_large_target.log: $(addprefix $(BUILD)/logs/,$(addsuffix .log,$(RX_TOA_LARGE_RUNS)))

# the ratio alone, so that it stays guarded while the change-of-mean check is a known failure
TESTS += rx_toa_large_ratio
rx_toa_large_ratio_CMD = $(subst --report $(BUILD)/rx/toa_large_target.txt,--checks ratio,$(rx_toa_large_target_CMD))
$(BUILD)/logs/rx_toa_large_ratio.log: $(addprefix $(BUILD)/logs/,$(addsuffix .log,$(RX_TOA_LARGE_RUNS)))

# the model alone in bins 3, 7, 11 and 15 at 10 dB without the echo, mean ToA error against the transmitter
TESTS += rx_toa_model_bins
rx_toa_model_bins_CMD = $(call sim_cmd,dv/rx/refmodel_tb.f,tb_refmodel,1,+seed=1 +esn0=10 +noise=0.0611 +channels=4 +echo=0 +epochs=36 +settle=10 +bias_limit=4)

TESTS += rx_slip
rx_slip_CMD = $(call sim_cmd,$(RX_TB),tb_rx,5,+CASE=slip +seed=5 +esn0=12 +watchdog=650000)

TESTS += rx_wrap_5m
rx_wrap_5m_CMD = $(call sim_cmd,$(RX_TB),tb_rx,6,+CASE=wrap +seed=6 +esn0=12 +rate=5000000 +epochs=16 +watchdog=600000)

# the same with the on-time power in mid-octave, where the loops' normalization is unambiguous
TESTS += rx_wrap_5m_mid
rx_wrap_5m_mid_CMD = $(call sim_cmd,$(RX_TB),tb_rx,6,+CASE=wrap +seed=6 +esn0=12 +rate=5000000 +epochs=16 +noise=0.0558 +watchdog=600000)

TESTS += rx_chreset
rx_chreset_CMD = $(call sim_cmd,$(RX_TB),tb_rx,7,+CASE=chreset +seed=7 +esn0=12 +watchdog=800000)

TESTS += rx_retune
rx_retune_CMD = $(call sim_cmd,$(RX_TB),tb_rx,8,+CASE=retune +seed=8 +esn0=12 +watchdog=850000)

TESTS += rx_isolation
rx_isolation_CMD = $(call sim_cmd,$(RX_TB),tb_rx_twin,9,+CASE=isolation +seed=9 +esn0=12 +epochs=8 +watchdog=800000)

TESTS += rx_large
rx_large_CMD = $(call sim_cmd,$(RX_TB),tb_rx_large,10,+CASE=frames +seed=10 +esn0=15 +epochs=6 +watchdog=650000)

TESTS += rx_early_access
rx_early_access_CMD = $(call sim_cmd,$(RX_TB),tb_rx,11,+CASE=early_access +seed=11 +watchdog=400)

# the whole input over two octaves in quarter-octave steps, loop and sync registers at reset
RX_LEVEL_STEPS := m4 m3 m2 m1 0 p1 p2 p3 p4

define rx_level_run
TESTS += rx_level_$(1)
rx_level_$(1)_CMD = $$(call sim_cmd,$$(RX_TB),tb_rx,21,+CASE=level +seed=21 +esn0=6 +epochs=6 +level=$(subst m,-,$(subst p,,$(1))) +watchdog=600000)
endef
$(foreach s,$(RX_LEVEL_STEPS),$(eval $(call rx_level_run,$(s))))

# sync threshold at reset, at the nominal level and 20 dB below, sync word normal and inverted
TESTS += rx_sync_0db rx_sync_0db_inv rx_sync_m20db rx_sync_m20db_inv
rx_sync_0db_CMD = $(call sim_cmd,$(RX_TB),tb_rx,22,+CASE=sync_level +seed=22 +esn0=6 +epochs=6 +level_db=0 +watchdog=600000)
rx_sync_0db_inv_CMD = $(call sim_cmd,$(RX_TB),tb_rx,22,+CASE=sync_level +seed=22 +esn0=6 +epochs=6 +level_db=0 +inverted +watchdog=600000)
rx_sync_m20db_CMD = $(call sim_cmd,$(RX_TB),tb_rx,22,+CASE=sync_level +seed=22 +esn0=6 +epochs=6 +level_db=-20 +watchdog=600000)
rx_sync_m20db_inv_CMD = $(call sim_cmd,$(RX_TB),tb_rx,22,+CASE=sync_level +seed=22 +esn0=6 +epochs=6 +level_db=-20 +inverted +watchdog=600000)

TESTS += rx_false_hit
rx_false_hit_CMD = $(call sim_cmd,$(RX_TB),tb_rx,23,+CASE=false_hit +seed=23 +esn0=12 +watchdog=600000)

TESTS += rx_large_acq_1m25 rx_large_acq_2m5 rx_large_acq_5m
rx_large_acq_1m25_CMD = $(call sim_cmd,$(RX_TB),tb_rx_large,24,+CASE=frames +seed=24 +esn0=6 +rate=1250000 +epochs=6 +watchdog=1200000)
rx_large_acq_2m5_CMD = $(call sim_cmd,$(RX_TB),tb_rx_large,25,+CASE=frames +seed=25 +esn0=6 +rate=2500000 +epochs=6 +watchdog=600000)
rx_large_acq_5m_CMD = $(call sim_cmd,$(RX_TB),tb_rx_large,26,+CASE=frames +seed=26 +esn0=6 +rate=5000000 +epochs=6 +watchdog=300000)

# two large builds on the same samples, the first retuned and reset on channel 3
TESTS += rx_large_retune rx_large_retune_commit
rx_large_retune_CMD = $(call sim_cmd,$(RX_TB),tb_rx_large_twin,27,+CASE=large_retune +seed=27 +esn0=15 +watchdog=1300000)
rx_large_retune_commit_CMD = $(call sim_cmd,$(RX_TB),tb_rx_large_twin,27,+CASE=large_retune +seed=27 +esn0=15 +commit_cycle +watchdog=1900000)

include dv/rx/acq_study.mk

# frame lock by confirmation: a master whose CRC fails in every frame at 2,500-symbol epochs,
# with the discipline loop enabled, and the same with the CRCs intact, which must jam
TESTS += rx_crc_bad rx_crc_bad_control
rx_crc_bad_CMD = $(call sim_cmd,$(RX_TB),tb_rx,28,+CASE=crc_bad +seed=28 +esn0=15 +epoch_len=2500 +epochs=6 +watchdog=6000000)
rx_crc_bad_control_CMD = $(call sim_cmd,$(RX_TB),tb_rx,28,+CASE=crc_bad +seed=28 +esn0=15 +epoch_len=2500 +epochs=6 +control +watchdog=6000000)

# a false hit in hunt, then the target's sync word with a failing CRC, inside the false
# candidate's collection and after it
TESTS += rx_false_hit_crc rx_false_hit_crc_far
rx_false_hit_crc_CMD = $(call sim_cmd,$(RX_TB),tb_rx,23,+CASE=false_hit +seed=23 +esn0=12 +spoil_target +watchdog=600000)
rx_false_hit_crc_far_CMD = $(call sim_cmd,$(RX_TB),tb_rx,23,+CASE=false_hit +seed=23 +esn0=12 +spoil_target +false_lead=200 +watchdog=600000)

# the same with the signal inverted before the confirming sync word, which must lock with the
# other polarity and count no cycle slip
TESTS += rx_false_hit_crc_flip
rx_false_hit_crc_flip_CMD = $(call sim_cmd,$(RX_TB),tb_rx,23,+CASE=false_hit +seed=23 +esn0=12 +spoil_target +flip_confirm +watchdog=600000)

# 20 epochs of noise alone at the 6 dB level, then carriers at +200 and -200 kHz, at the
# default input level and 20 dB below
TESTS += rx_noise_onset rx_noise_onset_m20db
rx_noise_onset_CMD = $(call sim_cmd,$(RX_TB),tb_rx,29,+CASE=noise_onset +seed=29 +esn0=6 +epochs=6 +watchdog=1800000)
rx_noise_onset_m20db_CMD = $(call sim_cmd,$(RX_TB),tb_rx,29,+CASE=noise_onset +seed=29 +esn0=6 +epochs=6 +level_db=-20 +watchdog=1800000)

# delays of the linear path at bins 3 and 5, open loop, from the energy centroid of one tapered pulse
TESTS += rx_delay_bin3 rx_delay_bin5
rx_delay_bin3_CMD = $(call sim_cmd,dv/rx/refmodel_tb.f,tb_refmodel,1,+seed=1 +esn0=40 +noise=0.002 +channels=1 +echo=0 +epochs=1 +offset=0 +ppm=0 +drift=0 +tapered +lone_symbol=100 +first_bin=3)
rx_delay_bin5_CMD = $(call sim_cmd,dv/rx/refmodel_tb.f,tb_refmodel,1,+seed=1 +esn0=40 +noise=0.002 +channels=1 +echo=0 +epochs=1 +offset=0 +ppm=0 +drift=0 +tapered +lone_symbol=100 +first_bin=5)

# closed-loop ToA of the transmitter's frames at 40 dB, tapered pulse and untapered, bin 3, with the strobe errors along the frame
TESTS += rx_toa_model_pulse rx_toa_model_rrc
rx_toa_model_pulse_CMD = $(call sim_cmd,dv/rx/refmodel_tb.f,tb_refmodel,1,+seed=1 +esn0=40 +noise=0.002 +channels=1 +echo=0 +epochs=100 +settle=10 +offset=0 +ppm=0 +drift=0 +delay=0 +master_offset=-20000 +tapered +profile +bias_limit=4)
rx_toa_model_rrc_CMD = $(call sim_cmd,dv/rx/refmodel_tb.f,tb_refmodel,1,+seed=1 +esn0=40 +noise=0.002 +channels=1 +echo=0 +epochs=100 +settle=10 +offset=0 +ppm=0 +drift=0 +delay=0 +master_offset=-20000 +profile +bias_limit=4)


# a carrier at 6 dB and -190 kHz on one channel, starting 781 symbols after the enable in the
# trial window that the enable opens, on noise of 1,800 codes RMS
TESTS += rx_onset_1m25
rx_onset_1m25_CMD = $(call sim_cmd,$(RX_TB),tb_rx,116,+CASE=onset +seed=116 +channels=1 +esn0=6 +rate=1250000 +offset=-190000 +onset=781 +noise=0.219727 +echo=0 +watchdog=1500000)

# a carrier at 6 dB and -184 kHz starting 300 symbols after the enable, without the echo and
# with the equalizer off, at seven carrier phases on the same noise
RX_ONSET_PHASES := 0 1 2 3 4 5 6

define rx_onset_phase_run
TESTS += rx_onset_2m5_p$(1)
rx_onset_2m5_p$(1)_CMD = $$(call sim_cmd,$$(RX_TB),tb_rx,31,+CASE=onset +seed=31 +channels=1 +esn0=6 +rate=2500000 +offset=-184000 +onset=300 +phases=7 +phase_index=$(1) +echo=0 +watchdog=800000)
endef
$(foreach p,$(RX_ONSET_PHASES),$(eval $(call rx_onset_phase_run,$(p))))

# eight onsets a run on the large build, at random within 1,100 symbols of the enable, 6 dB,
# 150 to 200 kHz of either sign
RX_ONSET_SWEEP_SEEDS := 40 41 42 43 44 45 46 47

define rx_onset_sweep_run
TESTS += rx_onset_sweep_s$(1)
rx_onset_sweep_s$(1)_CMD = $$(call sim_cmd,$$(RX_TB),tb_rx_large,$(1),+CASE=onset +seed=$(1) +esn0=6 +onset_max=1100 +offset_low=150000 +offset_high=200000 +watchdog=900000)
endef
$(foreach s,$(RX_ONSET_SWEEP_SEEDS),$(eval $(call rx_onset_sweep_run,$(s))))

# carriers at +-200 kHz present at the enable, their amplitude rising linearly to 6 dB over
# 3,000 symbols
TESTS += rx_fade_in
rx_fade_in_CMD = $(call sim_cmd,$(RX_TB),tb_rx,32,+CASE=fade +seed=32 +esn0=6 +ramp=3000 +watchdog=1500000)

# onsets at 5 MBd, eight a run on the large build, with the commands of make
# rx-onset-5m-sweep: the sweep's seeds whose onsets locked after the limit in the block or the
# model, and in each form two seeds that acquired every onset in time
RX_ONSET_5M_LATE := 1004 1008 1025 1032 1064 1077 1079 1110
RX_ONSET_5M_TIMELY := 1000 1002
RX_ONSET_5M_EQ_LATE := 1006 1053 1062 1109 1122 1124
RX_ONSET_5M_EQ_TIMELY := 1000 1001

define rx_onset_5m_run
TESTS += rx_onset_5m_$(1)s$(2)
rx_onset_5m_$(1)s$(2)_CMD = $$(call rx_onset_5m_cmd,$(3),$(2))
endef
$(foreach s,$(RX_ONSET_5M_LATE) $(RX_ONSET_5M_TIMELY),$(eval $(call rx_onset_5m_run,,$(s),plain)))
$(foreach s,$(RX_ONSET_5M_EQ_LATE) $(RX_ONSET_5M_EQ_TIMELY),$(eval $(call rx_onset_5m_run,eq_,$(s),eq)))
