# Times are in picoseconds and loads in femtofarads, the units of the ASAP7 libraries.

# CLOCK
set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# Margin for what the extracted wires and the clock tree may still differ from
# sign-off.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT DELAYS
# The partners launch from and capture into their own flops, with 30 % of the
# period on their side of each port and a short minimum for the hold check.
# The reset input gets the same budget, although only the synchronizer reads
# it (see RESET).
set clock_port [get_ports clk]
set all_data_inputs [delete_from_list [all_inputs] $clock_port]
set data_outputs [all_outputs]

set_input_delay -max [expr {0.30 * $clock_period}] -clock clk $all_data_inputs
set_input_delay -min [expr {0.02 * $clock_period}] -clock clk $all_data_inputs
set_output_delay -max [expr {0.30 * $clock_period}] -clock clk $data_outputs
set_output_delay -min [expr {0.02 * $clock_period}] -clock clk $data_outputs

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $all_data_inputs
set_load 2.0 $data_outputs

# DESIGN RULES
set_max_transition 320 [current_design]
set_max_fanout 16 [current_design]

# RESET
# rst_n is asynchronous and enters only through the reset synchronizer.
# The asynchronous pins are left out until the reset tree is buffered by
# placement; the clock tree step then times them (recovery and removal).
set_false_path -from [get_ports rst_n]
set_false_path -to [all_registers -async_pins]
