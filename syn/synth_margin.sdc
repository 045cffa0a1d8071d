# read by synthesis alone, after cbm.sdc
# the 140 ps above the sign-off setup uncertainty is margin for the wires, clock skew and
# buffers that layout adds, and layout itself times with the 60 ps of cbm.sdc
set_clock_uncertainty -setup 200 [get_clocks clk]
