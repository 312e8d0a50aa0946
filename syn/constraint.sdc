# Narva-LDPC timing constraints

# Create the 450 MHz clock
set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk]
# Keep cycle jitter out of hold checks, because launch and capture use the
# same edge there. What is left for hold is the skew margin.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Give every port a maximum and a minimum delay
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$clk_period * 0.3}] -clock clk $inputs
# Hold inputs until the clock tree insertion delay (about 500 ps at the slow
# corner) has passed, because the registers that drive them sit on a tree as
# deep as this one. Without it, every input needs a chain of hold buffers.
set_input_delay -min [expr {$clk_period * 0.25}] -clock clk $inputs
set_output_delay -max [expr {$clk_period * 0.3}] -clock clk [all_outputs]
set_output_delay -min 20 -clock clk [all_outputs]
