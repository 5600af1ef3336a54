# 400 MHz reference clock; ASAP7 times in picoseconds
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

# The same file constrains the top and each unit laid out alone, so the brake
# port is looked up quietly and exists only at the top.
set brake_port [get_ports -quiet i_pwr_brake]

# Inputs come from flops of the neighbouring logic on the same clock
set data_inputs [delete_from_list [all_inputs] [concat [get_ports i_clk] $brake_port]]
set_input_delay -clock clk -max [expr 0.30 * $clock_period] $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max [expr 0.30 * $clock_period] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# The power brake is asynchronous and enters through the two-flop synchronizer
if {[llength $brake_port] > 0} {
  set_false_path -from $brake_port
}

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
