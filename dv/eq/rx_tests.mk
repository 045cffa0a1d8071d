RX_EQ_TB := dv/rx/rx_tb.f
RX_EQ_POINTS := 10 20
RX_EQ_SEEDS := 1 2 3 4
RX_EQ_EPOCHS := 25
RX_EQ_GROUPS := near far fast

# echo delays in symbols of channels 0 to 3 and 4 to 7, zero for no echo, and the symbol rate
rx_eq_delays_near := +delay_a=1.5 +delay_b=2.5 +rate=2500000
rx_eq_delays_far := +delay_a=4 +delay_b=0 +rate=2500000
rx_eq_delays_fast := +delay_a=5 +delay_b=0 +rate=5000000

rx_eq_toa_file = $(BUILD)/eq/toa_$(1)_$(2)db_s$(3).txt

# echo removal: one echo of 0.1 per channel at four phases, ToA after the settle count
define rx_eq_toa_run
TESTS += rx_eq_toa_$(1)_$(2)db_s$(3)
rx_eq_toa_$(1)_$(2)db_s$(3)_CMD = mkdir -p $$(BUILD)/eq && $$(call sim_cmd,$$(RX_EQ_TB),tb_rx_large,$(3),+CASE=eq_toa +seed=$(3) +esn0=$(2) +noise=0.0611 +echo=0.1 $$(rx_eq_delays_$(1)) +measure=$$(RX_EQ_EPOCHS) +out=$$(call rx_eq_toa_file,$(1),$(2),$(3)))
endef
$(foreach g,$(RX_EQ_GROUPS),$(foreach p,$(RX_EQ_POINTS),$(foreach s,$(RX_EQ_SEEDS),$(eval $(call rx_eq_toa_run,$(g),$(p),$(s))))))

RX_EQ_TOA_RUNS := $(foreach g,$(RX_EQ_GROUPS),$(foreach p,$(RX_EQ_POINTS),$(foreach s,$(RX_EQ_SEEDS),rx_eq_toa_$(g)_$(p)db_s$(s))))

TESTS += rx_eq_echo
rx_eq_echo_CMD = $(PYTHON) dv/eq/eq_target.py echo --epochs $(shell expr $(words $(RX_EQ_SEEDS)) \* $(RX_EQ_EPOCHS)) \
  --case 2500000:1.5 --case 2500000:2.5 --case 2500000:4 --case 5000000:5 --case 2500000:0 --case 5000000:0 \
  --report $(BUILD)/eq/echo.txt \
  $(foreach g,$(RX_EQ_GROUPS),$(foreach p,$(RX_EQ_POINTS),$(foreach s,$(RX_EQ_SEEDS),$(call rx_eq_toa_file,$(g),$(p),$(s)))))
$(BUILD)/logs/rx_eq_echo.log: $(addprefix $(BUILD)/logs/,$(addsuffix .log,$(RX_EQ_TOA_RUNS)))

# no harm: four carriers without an echo, each on one channel with the equalizer off and one
# with it adapting from zero taps, 4 x 40 x 250 = 40,000 adapted symbols per point
RX_EQ_HARM_EPOCHS := 40

define rx_eq_harm_run
TESTS += rx_eq_harm_$(1)db
rx_eq_harm_$(1)db_CMD = mkdir -p $$(BUILD)/eq && $$(call sim_cmd,$$(RX_EQ_TB),tb_rx_large,3,+CASE=eq_harm +seed=3 +esn0=$(1) +noise=0.0611 +measure=$$(RX_EQ_HARM_EPOCHS) +out=$$(BUILD)/eq/harm_$(1)db.txt)
endef
$(foreach p,$(RX_EQ_POINTS),$(eval $(call rx_eq_harm_run,$(p))))

TESTS += rx_eq_harm
rx_eq_harm_CMD = $(PYTHON) dv/eq/eq_target.py harm --symbols 40000 --ratio 1.1 --report $(BUILD)/eq/harm.txt \
  $(foreach p,$(RX_EQ_POINTS),$(BUILD)/eq/harm_$(p)db.txt)
$(BUILD)/logs/rx_eq_harm.log: $(foreach p,$(RX_EQ_POINTS),$(BUILD)/logs/rx_eq_harm_$(p)db.log)

# convergence from zero taps at the default step, at the nominal level and 20 dB below
RX_EQ_CONVERGE_POINTS := 6 10 20
RX_EQ_LEVELS := 0 m20

define rx_eq_converge_run
TESTS += rx_eq_converge_$(1)db_$(2)
rx_eq_converge_$(1)db_$(2)_CMD = mkdir -p $$(BUILD)/eq && $$(call sim_cmd,$$(RX_EQ_TB),tb_rx_large,4,+CASE=eq_converge +seed=4 +esn0=$(1) +echo=0.1 +delay_a=1.5 +delay_b=2.5 +level_db=$(subst m,-,$(2)) +out=$$(BUILD)/eq/converge_$(1)db_$(2).txt)
endef
$(foreach p,$(RX_EQ_CONVERGE_POINTS),$(foreach l,$(RX_EQ_LEVELS),$(eval $(call rx_eq_converge_run,$(p),$(l)))))

TESTS += rx_eq_converge
rx_eq_converge_CMD = $(PYTHON) dv/eq/eq_target.py converge --residual -20 --report $(BUILD)/eq/converge.txt \
  $(foreach p,$(RX_EQ_CONVERGE_POINTS),$(foreach l,$(RX_EQ_LEVELS),$(BUILD)/eq/converge_$(p)db_$(l).txt))
$(BUILD)/logs/rx_eq_converge.log: $(foreach p,$(RX_EQ_CONVERGE_POINTS),$(foreach l,$(RX_EQ_LEVELS),$(BUILD)/logs/rx_eq_converge_$(p)db_$(l).log))
