# Narva-LDPC timing constraints

set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Constrain every port with separate maximum and minimum delays
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr $clk_period * 0.3] -clock clk $inputs
set_input_delay -min 20 -clock clk $inputs
set_output_delay -max [expr $clk_period * 0.3] -clock clk [all_outputs]
set_output_delay -min 20 -clock clk [all_outputs]
