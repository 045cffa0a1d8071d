RX_EQ_TB := dv/rx/rx_tb.f
RX_EQ_POINTS := 10 20
RX_EQ_EPOCHS := 50

# the recommended pulse table as dv/eq/eq_taps.py prints it, which the run checks against the
# model's; $(1) the run's name, $(2) the rate, $(3) the roll-off
rx_eq_table = mkdir -p $(BUILD)/eq && $(PYTHON) dv/eq/eq_taps.py --rate $(2) --roll-off $(3) --table > $(BUILD)/eq/table_$(1).txt
rx_eq_table_arg = +eq_table=$(BUILD)/eq/table_$(1).txt

# echo delays in symbols of channels 0 to 3 and 4 to 7, rate, roll-off and seeds of each group
rx_eq_delays_near := +delay_a=1.5 +delay_b=2.5
rx_eq_rate_near := 2500000
rx_eq_alpha_near := 0.25
rx_eq_seeds_near := 1 2
rx_eq_delays_far := +delay_a=4 +delay_b=4
rx_eq_rate_far := 2500000
rx_eq_alpha_far := 0.25
rx_eq_seeds_far := 1
rx_eq_delays_fast := +delay_a=5 +delay_b=5
rx_eq_rate_fast := 5000000
rx_eq_alpha_fast := 0.25
rx_eq_seeds_fast := 1
rx_eq_delays_wide := +delay_a=1.5 +delay_b=4
rx_eq_rate_wide := 2500000
rx_eq_alpha_wide := 0.35
rx_eq_seeds_wide := 1
rx_eq_delays_fastwide := +delay_a=2.5 +delay_b=5
rx_eq_rate_fastwide := 5000000
rx_eq_alpha_fastwide := 0.35
rx_eq_seeds_fastwide := 1

# the range ends, and beyond them half a symbol and 14 symbols, at 20 dB
rx_eq_delays_edge := +delay_a=1 +delay_b=12.5
rx_eq_rate_edge := 2500000
rx_eq_alpha_edge := 0.25
rx_eq_seeds_edge := 1
rx_eq_delays_outside := +delay_a=0.5 +delay_b=14 +from_epoch=32
rx_eq_rate_outside := 2500000
rx_eq_alpha_outside := 0.25
rx_eq_seeds_outside := 1

rx_eq_toa_file = $(BUILD)/eq/toa_$(1)_$(2)db_s$(3).txt

# cycle watchdogs of the ToA runs by rate
rx_eq_watchdog_1250000 := 4000000
rx_eq_watchdog_2500000 := 5000000
rx_eq_watchdog_5000000 := 2500000

# one echo of 0.1 per channel at four phases, ToA after the settle count
define rx_eq_toa_run
TESTS += rx_eq_toa_$(1)_$(2)db_s$(3)
rx_eq_toa_$(1)_$(2)db_s$(3)_CMD = $$(call rx_eq_table,toa_$(1)_$(2)db_s$(3),$$(rx_eq_rate_$(1)),$$(rx_eq_alpha_$(1))) && \
  $$(call sim_cmd,$$(RX_EQ_TB),tb_rx_large,$(3),+CASE=eq_toa +seed=$(3) +esn0=$(2) +noise=0.0611 +echo=0.1 \
  $$(rx_eq_delays_$(1)) +rate=$$(rx_eq_rate_$(1)) +alpha=$$(rx_eq_alpha_$(1)) +measure=$$(RX_EQ_EPOCHS) \
  +watchdog=$$(rx_eq_watchdog_$$(rx_eq_rate_$(1))) $$(call rx_eq_table_arg,toa_$(1)_$(2)db_s$(3)) +out=$$(call rx_eq_toa_file,$(1),$(2),$(3)))
endef
rx_eq_toa_runs = $(foreach p,$(2),$(foreach s,$(rx_eq_seeds_$(1)),rx_eq_toa_$(1)_$(p)db_s$(s)))
rx_eq_toa_files = $(foreach p,$(2),$(foreach s,$(rx_eq_seeds_$(1)),$(call rx_eq_toa_file,$(1),$(p),$(s))))
$(foreach g,near far fast wide fastwide,$(foreach p,$(RX_EQ_POINTS),$(foreach s,$(rx_eq_seeds_$(g)),$(eval $(call rx_eq_toa_run,$(g),$(p),$(s))))))
$(foreach g,edge outside,$(foreach s,$(rx_eq_seeds_$(g)),$(eval $(call rx_eq_toa_run,$(g),20,$(s)))))

# echo removal: 1.5, 2.5 and 4 symbols at 2.5 MBd and 1 us at 5 MBd, 100 epochs per case, from
# two seeds of one channel or one seed of two channels for each delay and phase
RX_EQ_ECHO_RUNS := $(foreach g,near far fast,$(call rx_eq_toa_runs,$(g),$(RX_EQ_POINTS)))
TESTS += rx_eq_echo
rx_eq_echo_CMD = $(PYTHON) dv/eq/eq_target.py echo --epochs 100 \
  --case 2500000:0.25:1.5 --case 2500000:0.25:2.5 --case 2500000:0.25:4 --case 5000000:0.25:5 \
  --report $(BUILD)/eq/echo.txt $(foreach g,near far fast,$(call rx_eq_toa_files,$(g),$(RX_EQ_POINTS)))
$(BUILD)/logs/rx_eq_echo.log: $(addprefix $(BUILD)/logs/,$(addsuffix .log,$(RX_EQ_ECHO_RUNS)))

# the same at roll-off 0.35, with 2.5 and 5 symbols at 5 MBd, 50 epochs per case
TESTS += rx_eq_echo_wide
rx_eq_echo_wide_CMD = $(PYTHON) dv/eq/eq_target.py echo --epochs 50 \
  --case 2500000:0.35:1.5 --case 2500000:0.35:4 --case 5000000:0.35:2.5 --case 5000000:0.35:5 \
  --report $(BUILD)/eq/echo_wide.txt $(foreach g,wide fastwide,$(call rx_eq_toa_files,$(g),$(RX_EQ_POINTS)))
$(BUILD)/logs/rx_eq_echo_wide.log: $(addprefix $(BUILD)/logs/,$(addsuffix .log,$(foreach g,wide fastwide,$(call rx_eq_toa_runs,$(g),$(RX_EQ_POINTS)))))

# echoes at the range ends meet the echo-removal limits
TESTS += rx_eq_edge
rx_eq_edge_CMD = $(PYTHON) dv/eq/eq_target.py echo --epochs 50 --points 20 \
  --case 2500000:0.25:1 --case 2500000:0.25:12.5 \
  --report $(BUILD)/eq/edge.txt $(call rx_eq_toa_files,edge,20)
$(BUILD)/logs/rx_eq_edge.log: $(addprefix $(BUILD)/logs/,$(addsuffix .log,$(call rx_eq_toa_runs,edge,20)))

# Echoes outside the range leave the bias that Equalizer numerics, Echoes outside the model
# states for an uncancelled echo (rate:roll-off:delay:phase index:bias in ns), or less where
# the channel tracks. It gives none for 14 symbols. Such a channel keeps starting and losing tracks and
# never settles, so these runs measure from epoch 32 on.
RX_EQ_OUTSIDE_BIAS := 2500000:0.25:0.5:0:12.54 2500000:0.25:0.5:1:0.00 2500000:0.25:0.5:2:-12.54 \
  2500000:0.25:0.5:3:0.00
TESTS += rx_eq_outside
rx_eq_outside_CMD = $(PYTHON) dv/eq/eq_target.py outside --epochs 50 --points 20 \
  --case 2500000:0.25:0.5 --case 2500000:0.25:14 $(foreach b,$(RX_EQ_OUTSIDE_BIAS),--bias $(b)) \
  --report $(BUILD)/eq/outside.txt $(call rx_eq_toa_files,outside,20)
$(BUILD)/logs/rx_eq_outside.log: $(addprefix $(BUILD)/logs/,$(addsuffix .log,$(call rx_eq_toa_runs,outside,20)))

# No harm: four carriers without an echo, each on one channel with the equalizer off (0 to 3)
# and one adapting from reset (4 to 7), 40 settled epochs, so 40,000 adapted symbols per point
RX_EQ_HARM_EPOCHS := 40
RX_EQ_HARM_SEEDS := 3

define rx_eq_harm_run
TESTS += rx_eq_harm_$(1)db_s$(2)
rx_eq_harm_$(1)db_s$(2)_CMD = $$(call rx_eq_table,harm_$(1)db_s$(2),2500000,0.25) && \
  $$(call sim_cmd,$$(RX_EQ_TB),tb_rx_large,$(2),+CASE=eq_harm +seed=$(2) +esn0=$(1) +noise=0.0611 \
  +measure=$$(RX_EQ_HARM_EPOCHS) +watchdog=4000000 $$(call rx_eq_table_arg,harm_$(1)db_s$(2)) \
  +out=$$(BUILD)/eq/harm_$(1)db_s$(2).txt)
endef
$(foreach p,$(RX_EQ_POINTS),$(foreach s,$(RX_EQ_HARM_SEEDS),$(eval $(call rx_eq_harm_run,$(p),$(s)))))
RX_EQ_HARM_RUNS := $(foreach p,$(RX_EQ_POINTS),$(foreach s,$(RX_EQ_HARM_SEEDS),rx_eq_harm_$(p)db_s$(s)))

TESTS += rx_eq_harm
rx_eq_harm_CMD = $(PYTHON) dv/eq/eq_target.py harm --symbols 40000 --ratio 1.1 \
  --require 2500000:0.25:10 --require 2500000:0.25:20 --report $(BUILD)/eq/harm.txt \
  $(foreach r,$(RX_EQ_HARM_RUNS),$(BUILD)/eq/$(patsubst rx_eq_%,%,$(r)).txt)
$(BUILD)/logs/rx_eq_harm.log: $(addprefix $(BUILD)/logs/,$(addsuffix .log,$(RX_EQ_HARM_RUNS)))

# the other rates and roll-off 0.35, 10 dB on carriers 0 and 1 and 20 dB on 2 and 3 of one
# run, 6 settled epochs, with the echo state read out
RX_EQ_HARM_MORE := 1m25_025 5m_025 1m25_035 2m5_035 5m_035
rx_eq_harm_rate_1m25_025 := +rate=1250000 +alpha=0.25
rx_eq_harm_rate_5m_025 := +rate=5000000 +alpha=0.25
rx_eq_harm_rate_1m25_035 := +rate=1250000 +alpha=0.35
rx_eq_harm_rate_2m5_035 := +rate=2500000 +alpha=0.35
rx_eq_harm_rate_5m_035 := +rate=5000000 +alpha=0.35
rx_eq_harm_watchdog_1250000 := 4000000
rx_eq_harm_watchdog_2500000 := 2000000
rx_eq_harm_watchdog_5000000 := 1000000

define rx_eq_harm_more_run
TESTS += rx_eq_harm_$(1)
rx_eq_harm_$(1)_CMD = $$(call rx_eq_table,harm_$(1),$$(patsubst +rate=%,%,$$(word 1,$$(rx_eq_harm_rate_$(1)))),$$(patsubst +alpha=%,%,$$(word 2,$$(rx_eq_harm_rate_$(1))))) && \
  $$(call sim_cmd,$$(RX_EQ_TB),tb_rx_large,7,+CASE=eq_harm +seed=7 +esn0=10 +esn0_upper=20 +noise=0.0611 \
  $$(rx_eq_harm_rate_$(1)) +measure=6 +watchdog=$$(rx_eq_harm_watchdog_$$(patsubst +rate=%,%,$$(word 1,$$(rx_eq_harm_rate_$(1))))) $$(call rx_eq_table_arg,harm_$(1)) \
  +out=$$(BUILD)/eq/harm_$(1).txt)
endef
$(foreach r,$(RX_EQ_HARM_MORE),$(eval $(call rx_eq_harm_more_run,$(r))))

TESTS += rx_eq_harm_rates
rx_eq_harm_rates_CMD = $(PYTHON) dv/eq/eq_target.py harm --symbols 3000 --ratio 1.1 \
  $(foreach r,1250000:0.25 5000000:0.25 1250000:0.35 2500000:0.35 5000000:0.35,--require $(r):10 --require $(r):20) \
  --report $(BUILD)/eq/harm_rates.txt $(foreach r,$(RX_EQ_HARM_MORE),$(BUILD)/eq/harm_$(r).txt)
$(BUILD)/logs/rx_eq_harm_rates.log: $(addprefix $(BUILD)/logs/,$(addsuffix .log,$(addprefix rx_eq_harm_,$(RX_EQ_HARM_MORE))))

# convergence from a clear at the default steps, at the nominal level and 20 dB below
RX_EQ_CONVERGE_POINTS := 6 10 20
RX_EQ_LEVELS := 0 m20

# the distances of gain, relative to the echo, and of delay from the true echo that Equalizer
# numerics, Convergence states (Es/N0:gain:symbols)
RX_EQ_DISTANCES := 20:0.05:0.03 10:0.10:0.06 6:0.20:0.12

define rx_eq_converge_run
TESTS += rx_eq_converge_$(1)db_$(2)
rx_eq_converge_$(1)db_$(2)_CMD = $$(call rx_eq_table,converge_$(1)db_$(2),2500000,0.25) && \
  $$(call sim_cmd,$$(RX_EQ_TB),tb_rx_large,4,+CASE=eq_converge +seed=4 +esn0=$(1) +echo=0.1 \
  +delay_a=1.5 +delay_b=2.5 +level_db=$(subst m,-,$(2)) +watchdog=1500000 \
  $$(call rx_eq_table_arg,converge_$(1)db_$(2)) +out=$$(BUILD)/eq/converge_$(1)db_$(2).txt)
endef
$(foreach p,$(RX_EQ_CONVERGE_POINTS),$(foreach l,$(RX_EQ_LEVELS),$(eval $(call rx_eq_converge_run,$(p),$(l)))))

TESTS += rx_eq_converge
rx_eq_converge_CMD = $(PYTHON) dv/eq/eq_target.py converge --residual -20 \
  $(foreach d,$(RX_EQ_DISTANCES),--distance $(d)) --report $(BUILD)/eq/converge.txt \
  $(foreach p,$(RX_EQ_CONVERGE_POINTS),$(foreach l,$(RX_EQ_LEVELS),$(BUILD)/eq/converge_$(p)db_$(l).txt))
$(BUILD)/logs/rx_eq_converge.log: $(foreach p,$(RX_EQ_CONVERGE_POINTS),$(foreach l,$(RX_EQ_LEVELS),$(BUILD)/logs/rx_eq_converge_$(p)db_$(l).log))

# two echoes of 0.1 and 0.05 at 5 and 8 symbols, the stronger first on channel 0 and last on
# channel 1; an echo that appears once channel 0 reports no echo
TESTS += rx_eq_two_echoes rx_eq_late_echo
rx_eq_two_echoes_CMD = $(call sim_cmd,$(RX_EQ_TB),tb_rx,12,+CASE=eq_two_echoes +seed=12 +esn0=20 \
  +rate=5000000 +echo=0.1 +echo2=0.05 +delay_a=5 +delay_b=8 +measure=4 +watchdog=1200000)
rx_eq_late_echo_CMD = $(call sim_cmd,$(RX_EQ_TB),tb_rx,13,+CASE=eq_late_echo +seed=13 +esn0=20 \
  +rate=5000000 +echo=0.1 +delay_a=5 +watchdog=700000)
