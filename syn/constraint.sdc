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

# An input that reaches a RAM macro pin through logic only is held from the
# arrival of that macro's clock on, at every corner. The macros hold their
# pins for 50 ps after the clock, and their clock can arrive later than at
# the registers of the neighbouring unit that launch the input (31 ps at the
# fast corner in the core assembled from the routed units), so a fixed delay
# from the clock edge leaves these paths short of hold there.
set input_names [dict create]
foreach port $inputs {
  dict set input_names [get_full_name $port] 1
}
set macros [dict create]
foreach macro [get_cells -quiet -hierarchical -filter "ref_name =~ fake*"] {
  dict set macros [get_full_name $macro] $macro
}
set macro_inputs [dict create]
foreach name [lsort [dict keys $macros]] {
  set clock_pins {}
  set data_pins {}
  foreach pin [get_pins -of_objects [dict get $macros $name]] {
    if {[get_property $pin direction] != "input"} {
      continue
    } elseif {[string match *clk [get_full_name $pin]]} {
      lappend clock_pins $pin
    } else {
      lappend data_pins $pin
    }
  }
  if {[llength $clock_pins] == 0} {
    error "constraint.sdc: RAM macro $name has no clock pin"
  }
  set ports {}
  foreach start [get_fanin -to $data_pins -flat -startpoints_only] {
    set start_name [get_full_name $start]
    if {[dict exists $input_names $start_name] && ![dict exists $macro_inputs $start_name]} {
      lappend ports $start_name
      dict set macro_inputs $start_name 1
    }
  }
  if {[llength $ports] > 0} {
    set reference [lindex $clock_pins 0]
    set_input_delay -max [expr {$clk_period * 0.3}] -clock clk -reference_pin $reference [get_ports $ports]
    set_input_delay -min 0 -clock clk -reference_pin $reference [get_ports $ports]
  }
}

# Hold the other inputs until the clock tree insertion delay has passed
# (about 200 to 300 ps at the slow corner at 16 lanes, more at 384), because
# the registers that drive them sit on a tree as deep as this one. Without
# it, every input needs a chain of hold buffers.
set register_inputs {}
foreach port $inputs {
  if {![dict exists $macro_inputs [get_full_name $port]]} {
    lappend register_inputs $port
  }
}
if {[llength $register_inputs] > 0} {
  set_input_delay -max [expr {$clk_period * 0.3}] -clock clk $register_inputs
  set_input_delay -min [expr {$clk_period * 0.25}] -clock clk $register_inputs
}
set_output_delay -max [expr {$clk_period * 0.3}] -clock clk [all_outputs]
set_output_delay -min 20 -clock clk [all_outputs]
