SYS_TB := dv/sys/sys_tb.f

TESTS += sys_agents
sys_agents_CMD = $(call sim_cmd,dv/sys/agents_tb.f,tb_agents,1,)

TESTS += sys_outputs
sys_outputs_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,1,+CASE=outputs +WATCHDOG=40000)

TESTS += sys_saturation
sys_saturation_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,2,+CASE=saturation +WATCHDOG=50000)

TESTS += sys_rollover_commit
sys_rollover_commit_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,3,+CASE=rollover_commit +WATCHDOG=450000)

TESTS += sys_resets
sys_resets_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,4,+CASE=resets +WATCHDOG=70000)

TESTS += sys_random_init
sys_random_init_CMD = $(call sim_cmd_random,$(SYS_TB),tb_sys,5,+CASE=outputs +WATCHDOG=40000,cbm_top)

TESTS += sys_jam
sys_jam_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,6,+CASE=jam +WATCHDOG=5000000)

TESTS += sys_switch
sys_switch_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,7,+CASE=switch +WATCHDOG=700000)

TESTS += sys_crc_bad
sys_crc_bad_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,8,+CASE=crc_bad +WATCHDOG=800000)

TESTS += sys_reset_stream
sys_reset_stream_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,9,+CASE=reset_stream +WATCHDOG=1200000)

TESTS += sys_index_wrap_20k
sys_index_wrap_20k_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,11,+CASE=index_wrap_20k +WATCHDOG=20000000)

TESTS += sys_index_wrap_10k
sys_index_wrap_10k_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,12,+CASE=index_wrap_10k +WATCHDOG=40000000)

TESTS += sys_buildout
sys_buildout_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,13,+CASE=buildout +WATCHDOG=9000000)

TESTS += sys_drift_half_epoch
sys_drift_half_epoch_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,14,+CASE=drift_half_epoch +WATCHDOG=7000000)

TESTS += sys_outlier_ref
sys_outlier_ref_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,15,+CASE=outlier_ref +WATCHDOG=600000)

TESTS += sys_outlier_holdover
sys_outlier_holdover_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,16,+CASE=outlier_holdover +WATCHDOG=900000)

TESTS += sys_retune_pending
sys_retune_pending_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,17,+CASE=retune_pending +WATCHDOG=800000)

TESTS += sys_sync_reset
sys_sync_reset_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,18,+CASE=sync_reset +WATCHDOG=5000000)

TESTS += sys_gap_reacquire
sys_gap_reacquire_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,19,+CASE=gap_reacquire +WATCHDOG=4000000)

TESTS += sys_reseed
sys_reseed_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,20,+CASE=reseed +WATCHDOG=900000)

TESTS += sys_buildout_switch
sys_buildout_switch_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,21,+CASE=buildout_switch +WATCHDOG=9000000)

TESTS += sys_time_valid_4k
sys_time_valid_4k_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,22,+CASE=time_valid_4k +WATCHDOG=70500000)

# the same seed with and without the master's frequency step, and the step response from the
# difference of the two runs
TESTS += sys_own_carrier
sys_own_carrier_CMD = mkdir -p $(BUILD)/sys && \
  $(call sim_cmd,$(SYS_TB),tb_sys,24,+CASE=own_carrier +step=0 +dump=$(BUILD)/sys/own_carrier_still.txt +WATCHDOG=40000000) && \
  $(call sim_cmd,$(SYS_TB),tb_sys,24,+CASE=own_carrier +dump=$(BUILD)/sys/own_carrier_step.txt +WATCHDOG=40000000) && \
  $(PYTHON) dv/sys/step_response.py $(BUILD)/sys/own_carrier_still.txt $(BUILD)/sys/own_carrier_step.txt

TESTS += sys_transmit_jam
sys_transmit_jam_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,25,+CASE=transmit_jam +WATCHDOG=400000)

TESTS += sys_tx_own_loop
sys_tx_own_loop_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,26,+CASE=tx_own_loop +WATCHDOG=4000000)

TESTS += sys_tx_jam
sys_tx_jam_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,27,+CASE=tx_jam +WATCHDOG=18000000)

TESTS += sys_tx_table
sys_tx_table_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,28,+CASE=tx_table +WATCHDOG=400000)

TESTS += sys_tx_resets
sys_tx_resets_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,29,+CASE=tx_resets +WATCHDOG=600000)

TESTS += sys_tx_stream
sys_tx_stream_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,30,+CASE=tx_stream +WATCHDOG=2300000)

# the equalizer switched on, cleared, stopped and restored on the reference after the jam, the
# echo 0.1 at 992 ns on its cable and the settle threshold at its reset value; the first follows
# the loop for five time constants after the switch-on, the second goes on at once
TESTS += sys_eq_reference sys_eq_restore
sys_eq_reference_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,31,+CASE=eq_reference +WATCHDOG=30000000)
sys_eq_restore_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,32,+CASE=eq_restore +WATCHDOG=12000000)

# a record whose sync came before the reference's equalizer settled arrives after the settle,
# and its marker must not steer the loop
TESTS += sys_eq_marker
sys_eq_marker_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,33,+CASE=eq_marker +WATCHDOG=1300000)

# the loop disabled and enabled again after its jam takes the next markers with no new jam
TESTS += sys_loop_reenable
sys_loop_reenable_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,41,+CASE=loop_reenable +WATCHDOG=450000)

# a load or loop soft reset swept across the release cycle of a held jam drops the jam
TESTS += sys_jam_release
sys_jam_release_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,42,+CASE=jam_release +WATCHDOG=1000000)

# a switch and a loss while the reference's update is held give each used marker its update
TESTS += sys_held_updates
sys_held_updates_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,43,+CASE=held_updates +WATCHDOG=430000)

# a software load 0 to 5 cycles after jam_i steps local time once, to the loaded value, and one
# 10 to 12 cycles after it steps local time twice
TESTS += sys_nco_load_jam
sys_nco_load_jam_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,51,+CASE=nco_load_jam +WATCHDOG=1730000)

# a load 6 to 9 cycles after jam_i, before the jam's step cycle, steps local time once, and no
# output strobes from the jam's step cycle to the load's
TESTS += sys_nco_load_jam_late
sys_nco_load_jam_late_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,52,+CASE=nco_load_jam_late +WATCHDOG=960000)

# a load whose new second comes one or two cycles after an old edge keeps strobes three cycles apart
TESTS += sys_nco_step_spacing
sys_nco_step_spacing_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,53,+CASE=nco_step_spacing +WATCHDOG=10000)

# a nominal increment of 2.9 and 2.98 ns committed with its code scale, then 3.0 ns again
TESTS += sys_nco_inc_scale
sys_nco_inc_scale_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,54,+CASE=nco_inc_scale +WATCHDOG=7000)

# loads just below 2^48 s and the wrap to 0 s
TESTS += sys_nco_second_wrap
sys_nco_second_wrap_CMD = $(call sim_cmd,$(SYS_TB),tb_sys,55,+CASE=nco_second_wrap +WATCHDOG=24000)
