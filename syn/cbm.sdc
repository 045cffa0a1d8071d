# block constraints, 333.33 MHz, ASAP7 time unit is the picosecond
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

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# the asynchronous reset enters through the synchronizer; its release is timed inside
set_false_path -from [get_ports rst_ni]

# the pins are driven by a small buffer and each output carries about four flop inputs
# and their wire, in the library's femtofarads
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk_i]]
set_load 3.0 [all_outputs]
