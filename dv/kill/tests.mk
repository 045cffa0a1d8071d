# matched filter against its formula: rounding steps, reset tokens, absent channel windows
TESTS += kill_mf
kill_mf_CMD = $(call sim_cmd,dv/kill/mf_kill_tb.f,tb_mf_kill,1,+seed=1)

# channelizer bins exactly zero for a zero input after a soft reset
TESTS += kill_chz_soft_reset
kill_chz_soft_reset_CMD = $(call sim_cmd,dv/kill/chz_kill_tb.f,tb_chz_kill,1,+seed=1)

# timing unit after reset tokens: first strobe on time, kinds alternating, idle loop steps
TESTS += kill_timing_reset
kill_timing_reset_CMD = $(call sim_cmd,dv/kill/timing_kill_tb.f,tb_timing_kill,1,+seed=1)

# timing loop driven to its limits by full-scale gains: every step a clamp value
TESTS += kill_timing_clamp
kill_timing_clamp_CMD = $(call sim_cmd,dv/kill/timing_kill_tb.f,tb_timing_kill,2,+seed=2 +clamp)

# integrator alone, at a gain that reaches its limit from one LSB of error
TESTS += kill_timing_integ
kill_timing_integ_CMD = $(call sim_cmd,dv/kill/timing_kill_tb.f,tb_timing_kill,3,+seed=3 +integ)

# symbol edges on the on-time strobes and no loop gain: the eye level stays negative
TESTS += kill_timing_eye_closed
kill_timing_eye_closed_CMD = $(call sim_cmd,dv/kill/timing_kill_tb.f,tb_timing_kill,4,+seed=4 +misaligned)

# selector cases on the small build, each watchdog about twice the case's end
KILL_SYS_TB := dv/sys/sys_tb.f

TESTS += kill_sys_priority_up
kill_sys_priority_up_CMD = $(call sim_cmd,$(KILL_SYS_TB),tb_sys,21,+CASE=priority_up +WATCHDOG=800000)

TESTS += kill_sys_priority_over_esn0
kill_sys_priority_over_esn0_CMD = $(call sim_cmd,$(KILL_SYS_TB),tb_sys,22,+CASE=priority_over_esn0 +WATCHDOG=800000)

TESTS += kill_sys_soft_reset_pair
kill_sys_soft_reset_pair_CMD = $(call sim_cmd,$(KILL_SYS_TB),tb_sys,23,+CASE=soft_reset_pair +WATCHDOG=400000)

# carrier loop on noise alone: three trials from zero 2048 ready strobes apart, the first at the reset's first ready strobe with the floor seeded 32 strobes into it, each dropped after 1024 strobes, never locked
TESTS += kill_carrier_restart
kill_carrier_restart_CMD = $(call sim_cmd,dv/kill/carrier_kill_tb.f,tb_carrier_kill,1,)

# lock level held at exactly half the lock-off threshold, where the aid runs at twice its gain, and one above it, where it runs at half
TESTS += kill_carrier_near_lock
kill_carrier_near_lock_CMD = $(call sim_cmd,dv/kill/carrier_kill_tb.f,tb_carrier_kill,2,+near_lock)

# signal step within the reset's trial window, after the floor's seed: the loop restarts from zero at its pass, drops after 1024 strobes without lock and passes again
TESTS += kill_carrier_onset
kill_carrier_onset_CMD = $(call sim_cmd,dv/kill/carrier_kill_tb.f,tb_carrier_kill,3,+onset)

# full-scale integral and aid gains on noise: the frequency word at both limits, the aid's shift held at 31 far from lock and at 0 near it, and the phase turned a quarter cycle at negative levels
TESTS += kill_carrier_saturate
kill_carrier_saturate_CMD = $(call sim_cmd,dv/kill/carrier_kill_tb.f,tb_carrier_kill,4,+saturate)
