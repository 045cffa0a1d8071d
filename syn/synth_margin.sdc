# layout margin, read by synthesis after cbm.sdc
# Synthesis alone times against 200 ps of clock uncertainty instead of the 60 ps in cbm.sdc.
# The extra 140 ps is held back for wires, clock skew and buffers that the layout adds,
# so cbm.sdc keeps the sign-off clock unchanged.
set_clock_uncertainty 200 [get_clocks clk]
