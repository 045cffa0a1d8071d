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
