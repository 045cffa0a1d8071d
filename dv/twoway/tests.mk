TWOWAY_TB := dv/twoway/twoway_tb.f
TWOWAY_SEEDS := 1 2 3 4 5 6
TWOWAY_EPOCHS := 100
TWOWAY_STEER_EPOCHS := 350
TWOWAY_WATCHDOG := 5800000

# cable in ns, echo gain and Es/N0 in dB of each measured point
TWOWAY_POINTS := 5ns_10db 5ns_20db 500ns_10db 500ns_20db 500ns_eq_10db 500ns_eq_20db
twoway_cable_5ns_10db := 5
twoway_cable_5ns_20db := 5
twoway_cable_500ns_10db := 500
twoway_cable_500ns_20db := 500
twoway_cable_500ns_eq_10db := 500
twoway_cable_500ns_eq_20db := 500
twoway_echo_5ns_10db := 0
twoway_echo_5ns_20db := 0
twoway_echo_500ns_10db := 0.1
twoway_echo_500ns_20db := 0.1
twoway_echo_500ns_eq_10db := 0.1
twoway_echo_500ns_eq_20db := 0.1
twoway_esn0_5ns_10db := 10
twoway_esn0_5ns_20db := 20
twoway_esn0_500ns_10db := 10
twoway_esn0_500ns_20db := 20
twoway_esn0_500ns_eq_10db := 10
twoway_esn0_500ns_eq_20db := 20
twoway_seed_base_5ns_10db := 100
twoway_seed_base_5ns_20db := 200
twoway_seed_base_500ns_10db := 300
twoway_seed_base_500ns_20db := 400
twoway_seed_base_500ns_eq_10db := 300
twoway_seed_base_500ns_eq_20db := 400

# the equalized points start their settle once both equalizers track the echo and report
# settled, after the search and the settle count of 20 epochs
twoway_eq_5ns_10db := +settle=6
twoway_eq_5ns_20db := +settle=6
twoway_eq_500ns_10db := +settle=6
twoway_eq_500ns_20db := +settle=6
twoway_eq_500ns_eq_10db := +eq +settle=2
twoway_eq_500ns_eq_20db := +eq +settle=2
twoway_watchdog_500ns_eq_10db := 9000000
twoway_watchdog_500ns_eq_20db := 9000000
twoway_watchdog = $(or $(twoway_watchdog_$(1)),$(TWOWAY_WATCHDOG))

twoway_args = +CASE=exchange +esn0=$(twoway_esn0_$(1)) +cable=$(twoway_cable_$(1)) +echo=$(twoway_echo_$(1)) $(twoway_eq_$(1))

# each run acquires on its own and measures TWOWAY_EPOCHS epochs of both directions
define twoway_run
TESTS += twoway_$(1)_s$(2)
twoway_$(1)_s$(2)_CMD = mkdir -p $$(BUILD)/twoway && $$(call sim_cmd,$$(TWOWAY_TB),tb_twoway,$(2),$$(call twoway_args,$(1)) +seed=$$(shell expr $$(twoway_seed_base_$(1)) + $(2)) +measure=$$(TWOWAY_EPOCHS) +out=$$(BUILD)/twoway/$(1)_s$(2).txt +WATCHDOG=$$(call twoway_watchdog,$(1)))
endef
$(foreach p,$(TWOWAY_POINTS),$(foreach s,$(TWOWAY_SEEDS),$(eval $(call twoway_run,$(p),$(s)))))

# B's frequency word steered to the nominal increment's offset, in a longer run of the 500 ns point
TESTS += twoway_steer
twoway_steer_CMD = mkdir -p $(BUILD)/twoway && $(call sim_cmd,$(TWOWAY_TB),tb_twoway,7,$(call twoway_args,500ns_20db) +seed=407 +measure=$(TWOWAY_STEER_EPOCHS) +check_freq +out=$(BUILD)/twoway/500ns_20db_steer.txt +WATCHDOG=16000000)

# offset and delay of each point against the truth and the double-precision models
twoway_files = $(foreach s,$(TWOWAY_SEEDS),$(BUILD)/twoway/$(1)_s$(s).txt)
twoway_least = $(shell expr $(words $(TWOWAY_SEEDS)) \* $(TWOWAY_EPOCHS) \* 95 / 100)

define twoway_figure
TESTS += twoway_$(1)
twoway_$(1)_CMD = $$(PYTHON) dv/twoway/twoway_target.py --epochs $$(twoway_least) --ratio 1.25 --sigmas 3 --report $$(BUILD)/twoway/$(1).txt $$(call twoway_files,$(1))
$$(BUILD)/logs/twoway_$(1).log: $$(foreach s,$$(TWOWAY_SEEDS),$$(BUILD)/logs/twoway_$(1)_s$$(s).log)
endef
$(foreach p,$(TWOWAY_POINTS),$(eval $(call twoway_figure,$(p))))

# the ratio and the block's mean against the model's alone, so that they stay guarded while the
# mean against the truth is a known failure
define twoway_guard
TESTS += twoway_$(1)_ratio
twoway_$(1)_ratio_CMD = $$(PYTHON) dv/twoway/twoway_target.py --epochs $$(twoway_least) --ratio 1.25 --sigmas 3 --checks ratio,model $$(call twoway_files,$(1))
$$(BUILD)/logs/twoway_$(1)_ratio.log: $$(foreach s,$$(TWOWAY_SEEDS),$$(BUILD)/logs/twoway_$(1)_s$$(s).log)
endef
$(foreach p,$(TWOWAY_POINTS),$(eval $(call twoway_guard,$(p))))

# one block's own frames through a 5 ns cable into its own receiver
TESTS += twoway_loopback
twoway_loopback_CMD = mkdir -p $(BUILD)/twoway && $(call sim_cmd,$(TWOWAY_TB),tb_twoway,8,+CASE=loopback +seed=8 +esn0=20 +cable=5 +settle=4 +measure=20 +out=$(BUILD)/twoway/loopback.txt +WATCHDOG=1600000)
