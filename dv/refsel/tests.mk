# epoch numbers, pairs, offsets and outliers of the selector's marker checks
TESTS += refsel_markers
refsel_markers_CMD = $(call sim_cmd,dv/refsel/refsel_tb.f,tb_refsel,1,+CASE=markers)

# a start-of-second marker with a nonzero index before the jam
TESTS += refsel_sos_index
refsel_sos_index_CMD = $(call sim_cmd,dv/refsel/refsel_tb.f,tb_refsel,2,+CASE=sos_index)

# equalizer on and unsettled: never taken, and changes of an equalizer that is off
TESTS += refsel_eq_unsettled
refsel_eq_unsettled_CMD = $(call sim_cmd,dv/refsel/refsel_tb.f,tb_refsel,3,+CASE=eq_unsettled)

# a change on the reference: holdover, then the same channel resumed without build-out
TESTS += refsel_eq_resume
refsel_eq_resume_CMD = $(call sim_cmd,dv/refsel/refsel_tb.f,tb_refsel,4,+CASE=eq_resume)

# a change on the reference while another channel can be taken: no resumption
TESTS += refsel_eq_other
refsel_eq_other_CMD = $(call sim_cmd,dv/refsel/refsel_tb.f,tb_refsel,5,+CASE=eq_other)

# a loop jam while the changed reference waits: taken back through the build-out
TESTS += refsel_eq_jam
refsel_eq_jam_CMD = $(call sim_cmd,dv/refsel/refsel_tb.f,tb_refsel,6,+CASE=eq_jam)

# channel 0 resumed at another channel's record: its own marker detected before the settle
# is not used, the next settled one is
TESTS += refsel_eq_record
refsel_eq_record_CMD = $(call sim_cmd,dv/refsel/refsel_tb.f,tb_refsel,7,+CASE=eq_record)

# a marker detected before a switch-on that settles at once carries the equalizer off and is
# not used
TESTS += refsel_eq_record_off
refsel_eq_record_off_CMD = $(call sim_cmd,dv/refsel/refsel_tb.f,tb_refsel,8,+CASE=eq_record_off)

# the start of a track on the reference: holdover, the settled record in flight unused, and
# the same channel resumed without build-out once settled
TESTS += refsel_eq_track_start
refsel_eq_track_start_CMD = $(call sim_cmd,dv/refsel/refsel_tb.f,tb_refsel,9,+CASE=eq_track_start)

# a software load or soft reset in the cycle of a held update's release drops the update
TESTS += refsel_release_pulse
refsel_release_pulse_CMD = $(call sim_cmd,dv/refsel/refsel_tb.f,tb_refsel,10,+CASE=release_pulse)

# a switch while the reference's update is held: both updates released, each at its own record's
# latency
TESTS += refsel_held_switch
refsel_held_switch_CMD = $(call sim_cmd,dv/refsel/refsel_tb.f,tb_refsel,11,+CASE=held_switch)

# the reference lost with its update held and another channel taken within the latency
TESTS += refsel_held_loss
refsel_held_loss_CMD = $(call sim_cmd,dv/refsel/refsel_tb.f,tb_refsel,12,+CASE=held_loss)

# updates held in another order than they are due are released in due order
TESTS += refsel_held_order
refsel_held_order_CMD = $(call sim_cmd,dv/refsel/refsel_tb.f,tb_refsel,13,+CASE=held_order)
