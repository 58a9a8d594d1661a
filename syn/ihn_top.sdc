# Times are in picoseconds and loads in femtofarads, the units of the ASAP7 libraries.

# CLOCK
set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# Margin for the clock tree and for what layout adds to the estimated wires.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT DELAYS
# The interface specification sets no external budget. The partners are taken
# to launch from and capture into their own flops, with 30 % of the period on
# their side of each port, and with a short minimum for the hold check.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set data_outputs [all_outputs]

set_input_delay -max [expr {0.30 * $clock_period}] -clock clk $data_inputs
set_input_delay -min [expr {0.02 * $clock_period}] -clock clk $data_inputs
set_output_delay -max [expr {0.30 * $clock_period}] -clock clk $data_outputs
set_output_delay -min [expr {0.02 * $clock_period}] -clock clk $data_outputs

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# DESIGN RULES
# The slew limit is the cell libraries' own default. Synthesis still leaves
# the buffers of some wide nets to layout, such as the write data shared by
# the tiles of one RAM, so the netlist before layout can exceed it.
set_max_transition 320 [current_design]
set_max_fanout 16 [current_design]

# RESET
# The reset input is asynchronous and enters through the reset synchronizer.
# Its tree is buffered only at placement, so until then only data pins are
# timed and the asynchronous pins of the flops are left out.
set_false_path -from [get_ports rst_n]
set_false_path -to [all_registers -async_pins]
