# Narva-LDPC timing constraints

# Create the 450 MHz clock
set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk]
# Keep cycle jitter out of hold checks, because launch and capture use the
# same edge there. What is left for hold is the skew margin.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budgets
set port_max [expr {$clk_period * 0.3}]
set capture_hold 10

# Drive and load every port as a neighbouring unit would
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]

# A unit's ports face the registers and macros of the neighbouring units,
# whose clocks the enclosing level balances to the latency of this unit's own
# tree. Every port is therefore timed from the arrival of the clock at the
# first register or macro behind it (-reference_pin), which follows the tree
# at every corner. The minimum input delay is 0 from that pin, so the driving
# register is given no clock-to-output delay, and the skew left between the
# units is covered by the hold uncertainty. An output must hold past the
# reference clock by the capturing register's hold time. OpenSTA keeps one
# reference pin per port, so the maximum delays use the same pin.

# Give the clock pin of the cell that holds an endpoint or startpoint pin
proc nrv_clock_pin {pin_name} {
  if {[string first / $pin_name] < 0} {
    return ""
  }
  set cell [get_cells -of_objects [get_pins $pin_name]]
  set clocks {}
  foreach pin [get_pins -of_objects $cell] {
    if {[get_property $pin direction] == "input" && [get_property $pin is_register_clock]} {
      lappend clocks [get_full_name $pin]
    }
  }
  if {[llength $clocks] == 0} {
    return ""
  }
  # Use the write clock of a two-port macro, which shares one net with its read clock
  return [get_pins [lindex [lsort -decreasing $clocks] 0]]
}

# Give the clock pin of the first macro in a list of pins, or else of the
# first register, by name. Macros come first because their clocks can sit
# later on the tree than the registers of the same unit.
proc nrv_first_clock {pins} {
  set macro_names {}
  set register_names {}
  foreach pin $pins {
    set name [get_full_name $pin]
    if {[string first / $name] < 0} {
      continue
    } elseif {[string match fake* [get_property [get_cells -of_objects $pin] ref_name]]} {
      lappend macro_names $name
    } else {
      lappend register_names $name
    }
  }
  foreach name [concat [lsort $macro_names] [lsort $register_names]] {
    set clock [nrv_clock_pin $name]
    if {$clock != ""} {
      return $clock
    }
  }
  return ""
}

# Reference each input to the first macro or register it reaches
set input_reference [dict create]
foreach port $inputs {
  set name [get_full_name $port]
  set reference [nrv_first_clock [get_fanout -from $port -flat -endpoints_only]]
  if {$reference != ""} {
    set_input_delay -max $port_max -clock clk -reference_pin $reference $port
    set_input_delay -min 0 -clock clk -reference_pin $reference $port
    dict set input_reference $name $reference
  } else {
    set_input_delay -max $port_max -clock clk $port
    set_input_delay -min 0 -clock clk $port
  }
}

# Reference each output to the first register that launches it, or else to
# the reference of the first input that reaches it
foreach port [all_outputs] {
  set starts [get_fanin -to $port -flat -startpoints_only]
  set reference [nrv_first_clock $starts]
  if {$reference == ""} {
    foreach start $starts {
      set start_name [get_full_name $start]
      if {[dict exists $input_reference $start_name]} {
        set reference [dict get $input_reference $start_name]
        break
      }
    }
  }
  if {$reference != ""} {
    set_output_delay -max $port_max -clock clk -reference_pin $reference $port
    set_output_delay -min [expr {-$capture_hold}] -clock clk -reference_pin $reference $port
  } else {
    set_output_delay -max $port_max -clock clk $port
    set_output_delay -min [expr {-$capture_hold}] -clock clk $port
  }
}
