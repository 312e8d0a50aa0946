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

# Hold an input that reaches a RAM macro pin without passing a register from
# the arrival of that macro's clock on, at every corner. The macros hold their
# pins for 50 ps after the clock, and their clock can arrive later than at the
# registers of the neighbouring unit that launch the input, so a fixed delay
# from the clock edge left these paths short of hold at the fast corner in
# the core assembled from the routed units. OpenSTA keeps one reference pin
# per port, so the maximum delay is taken from the macro clock as well, and
# registers that the same input reaches are held to the same rule.
set input_names [dict create]
foreach port $inputs {
  dict set input_names [get_full_name $port] 1
}

# Find the macros in name order
set macros [dict create]
foreach macro [get_cells -quiet -hierarchical -filter "ref_name =~ fake*"] {
  dict set macros [get_full_name $macro] $macro
}

# Reference each input to the first macro it reaches. A two-port macro is
# referenced to its write clock, which shares one net with its read clock.
set macro_inputs [dict create]
foreach name [lsort [dict keys $macros]] {
  set clock_pins [dict create]
  set data_pins {}
  foreach pin [get_pins -of_objects [dict get $macros $name]] {
    set pin_name [get_full_name $pin]
    if {[get_property $pin direction] != "input"} {
      continue
    } elseif {[string match *clk $pin_name]} {
      dict set clock_pins $pin_name $pin
    } else {
      lappend data_pins $pin
    }
  }
  if {[dict size $clock_pins] == 0} {
    error "constraint.sdc: RAM macro $name has no clock pin"
  }
  set reference [dict get $clock_pins [lindex [lsort -decreasing [dict keys $clock_pins]] 0]]

  set ports {}
  foreach start [get_fanin -to $data_pins -flat -startpoints_only] {
    set start_name [get_full_name $start]
    if {[dict exists $input_names $start_name] && ![dict exists $macro_inputs $start_name]} {
      lappend ports $start_name
      dict set macro_inputs $start_name 1
    }
  }
  if {[llength $ports] > 0} {
    set_input_delay -max [expr {$clk_period * 0.3}] -clock clk -reference_pin $reference [get_ports $ports]
    set_input_delay -min 0 -clock clk -reference_pin $reference [get_ports $ports]
  }
}

# Hold the other inputs until the clock tree insertion delay has passed,
# because the registers that drive them sit on a tree as deep as this one.
# Without it, every input needs a chain of hold buffers.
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
