# Times are in picoseconds and loads in femtofarads, the units of the ASAP7 libraries.

# CLOCK
set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# Margin for what the extracted wires and the clock tree may still differ from
# sign-off.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT CLOCK
# The partners' flops sit behind a clock tree like ours, so the ports are timed
# against a virtual clock whose source latency is the expected insertion delay
# of the tree. Against the ideal clock a short minimum input delay meets a
# capturing flop whose clock comes some 150 ps later, which hold repair would
# have to make up with buffers on every input. The same figure is the real
# clock's ideal latency before the tree is built, so the ports keep their
# budget in every step; once the tree is propagated its own latency counts.
# A virtual clock's latency must be a source latency, or it is dropped after
# the tree is built.
set clock_insertion 150
set_clock_latency $clock_insertion [get_clocks clk]
create_clock -name clk_port -period $clock_period
set_clock_latency -source $clock_insertion [get_clocks clk_port]
set_clock_uncertainty -setup 50 [get_clocks clk_port]
set_clock_uncertainty -hold 20 [get_clocks clk_port]

# PORT DELAYS
# The partners launch from and capture into their own flops, with 30 % of the
# period on their side of each port and a short minimum for the hold check,
# both counted from the partner's clock at its flops.
# The reset input gets the same budget, although only the synchronizer reads
# it (see RESET).
set clock_port [get_ports clk]
set all_data_inputs [delete_from_list [all_inputs] $clock_port]
set data_outputs [all_outputs]

set_input_delay -max [expr {0.30 * $clock_period}] -clock clk_port $all_data_inputs
set_input_delay -min [expr {0.02 * $clock_period}] -clock clk_port $all_data_inputs
set_output_delay -max [expr {0.30 * $clock_period}] -clock clk_port $data_outputs
set_output_delay -min [expr {0.02 * $clock_period}] -clock clk_port $data_outputs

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
