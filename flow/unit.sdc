set clock_period 3000
set input_max 600
set input_min 50
set output_max 600
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]
# setup keeps all 60 ps, for jitter and for the skew of a clock tree that is not yet built
set_clock_uncertainty -setup 60 [get_clocks clk]
# hold compares paths launched by one edge, so jitter cancels, and 20 ps is kept for the skew
# that the propagated clock does not show
set_clock_uncertainty -hold 20 [get_clocks clk]

# a unit's rst_ni comes from the block's reset synchronizer, so it is timed like any other input
set unit_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max $input_max $unit_inputs
set_input_delay -clock clk -min $input_min $unit_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# A unit's ports meet other units' ports inside the block, so they get no driving cell or
# load of their own; the block's pins get them in the block constraints.

# ports of paths that cross two units with logic on both sides
# The flat budgets above bound a path only where one side of the boundary is a register. On
# the ports below the driving unit must settle by a given time after the clock edge, which
# its sign-off checks with its own clock tree, and the reading unit takes the value at that
# time, which its sign-off checks against its own tree, so the two budgets add up to the
# period. Each time splits the spare time of the whole build synthesized with the units kept
# (make synth's constraints, both builds), with the drivers' trees taken at the synthesis
# estimate (180 to 280 ps at the slow corner).
proc port_bits {name low high} {
  set ports {}
  for {set bit $low} {$bit <= $high} {incr bit} {
    lappend ports {*}[get_ports -quiet "$name\[$bit\]"]
  }
  return $ports
}

proc settle_by {ports time} {
  global clock_period
  foreach port $ports {
    if {[get_property $port direction] eq "output"} {
      set_output_delay -clock clk -max [expr {$clock_period - $time}] $port
    } else {
      set_input_delay -clock clk -max $time $port
    }
  }
}

# The imaginary interpolant (bits 18:1 of interp_token_t, above sym_lock) leaves the timing
# unit through the interpolator's rounding adder, about 1,850 ps after its registers, and
# enters the equalizer's history and output register within about 300 ps. Every other bit of
# interp_next_o comes straight from a flop and keeps the flat budget.
settle_by [port_bits interp_next_o 1 18] 2400
settle_by [port_bits interp_next_i 1 18] 2400

# The real part of eq_next_o (bits 36:19) is the equalizer's per-slot choice, about 1,300 ps
# behind the interpolator's header in the large build, and the Gardner detector subtracts it
# into a register in about 850 ps. The detector reads no other bit of eq_next_i.
settle_by [port_bits eq_next_o 19 36] 2200
settle_by [port_bits eq_next_i 19 36] 2200
# The imaginary part passes the equalizer to eq_next_o late, where nothing reads it.
set late_imaginary [port_bits interp_next_i 1 18]
if {[llength $late_imaginary]} {
  set_false_path -from $late_imaginary -to [port_bits eq_next_o 1 18]
}

# The earliest change on these two ports follows the driver's own clock tree, about 90 ps at
# the fast corner (half the synthesis estimate at the slow one), and a clock-to-output of
# about 35 ps. The reader takes 100 ps, so that hold repair does not pad the equalizer's
# feedthrough for a tree that the driver has as well, and the driver is held to 80 ps by a
# minimum output delay of -60 ps (the two add up to the 40 ps of hold uncertainty on both
# sides).
foreach name {interp_next eq_next} {
  set reader [get_ports -quiet "${name}_i*"]
  set driver [get_ports -quiet "${name}_o*"]
  if {[llength $reader]} {
    set_input_delay -clock clk -min 100 $reader
  }
  if {[llength $driver]} {
    set_output_delay -clock clk -min -60 $driver
  }
}

# The equalizer's settled flag compares the settle count with settle_thresh_i, about 500 ps
# after that input in the large build, and the reference selector takes eq_state_i into its
# rank within about 1,300 ps.
if {[llength [get_ports -quiet eq_next_o*]]} {
  settle_by [get_ports state_o*] 1500
}
settle_by [get_ports -quiet eq_state_i*] 1500

# The transmitter's idle and framing flags pass a few gates after its registers and after
# cfg_i, and the register block reads them through its read multiplexer.
if {[llength [get_ports -quiet dac_data_o*]]} {
  settle_by [get_ports state_o*] 900
}
settle_by [get_ports -quiet tx_state_i*] 900

# The register block decodes each RAM request's req from the target register, under 300 ps,
# and a reader takes a request into its access state within about 1,100 ps.
settle_by [get_ports -quiet {chz_ram_req_o* mf_ram_req_o* tx_ram_req_o* eq_est_req_o* eq_table_req_o*}] 700
settle_by [get_ports -quiet {ram_req_i* est_req_i* table_req_i*}] 700

# The channelizer's event flags and the two event outputs that the block's glue ORs into
# chan_events pass at most a gate after a register. They keep the readers' flat budget,
# which their drivers are held to, less 50 ps for the glue's gate.
if {[llength [get_ports -quiet adc_data_i*]]} {
  settle_by [get_ports events_o*] $input_max
}
settle_by [get_ports -quiet {chan_events_o* lock_loss_o*}] [expr {$input_max - 50}]
