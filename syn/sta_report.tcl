# Timing report for a synthesized or routed netlist

set stage $::env(NRV_STAGE)
set results $::env(NRV_RESULTS)
set top $::env(NRV_TOP)
set report $::env(NRV_REPORT)

# Describe the worst path of one corner in a line
proc worst_path {corner min_max} {
  set path_end [lindex [find_timing_paths -path_delay $min_max -scenes $corner -group_path_count 1] 0]
  set pins [[$path_end path] pins]

  # Find the launching pin, past any clock network
  set start_index [expr {[llength $pins] - 1}]
  for {set index 0} {$index < [llength $pins]} {incr index} {
    if {[get_property [lindex $pins $index] is_register_clock]} {
      set start_index $index
      break
    }
  }
  set start_pin [lindex $pins $start_index]

  # Count cell outputs after the launching register
  set levels 0
  foreach pin [lrange $pins 0 [expr {$start_index - 1}]] {
    if {[get_property $pin direction] == "output"} {
      incr levels
    }
  }
  if {[get_property $start_pin is_register_clock]} {
    incr levels -1
  }
  return [format "from %s to %s, %d logic levels" \
    [get_full_name $start_pin] [get_full_name [$path_end pin]] $levels]
}

# Read libraries per corner
if {$stage == "final"} {
  set corners {WC BC}
} else {
  set corners {WC}
}
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

# Read the netlist and its constraints
if {$stage == "final"} {
  read_verilog $results/6_final.v
  link_design $top
  read_sdc $results/6_final.sdc
  read_spef $results/6_final.spef
} else {
  if {[info exists ::env(NRV_SUBMODULES)]} {
    foreach netlist $::env(NRV_SUBMODULES) {
      read_verilog $netlist
    }
  }

  # Use the netlist with black-box parameters stripped, where there is one
  if {[file exists $results/1_2_yosys_sta.v]} {
    read_verilog $results/1_2_yosys_sta.v
  } else {
    read_verilog $results/1_2_yosys.v
  }
  link_design $top
  read_sdc $results/1_2_yosys.sdc

  # Cut paths from rst_n before placement, because the reset net is unbuffered
  # until placement and its fanout delay would hide the data paths.
  set reset [get_ports -quiet rst_n]
  if {[llength $reset] > 0} {
    set_false_path -from $reset
  }
}

# Count cells and area, leaving out fill and tap cells
set cell_count 0
set macro_count 0
set area 0.0
foreach inst [get_cells -hierarchical *] {
  set cell [get_property $inst ref_name]
  if {[catch {get_property [get_property $inst liberty_cell] area} cell_area]
      || [regexp {^(FILLER|TAPCELL|DECAP)} $cell]} {
    continue
  }
  incr cell_count
  if {[regexp {^fake} $cell]} {
    incr macro_count
  }
  set area [expr {$area + $cell_area}]
}

# Write the summary
set checks {max setup}
if {$stage == "final"} {
  lappend checks min hold
}
set lines [list [format "%s: %d cells (%d macros), area %.1f um2" $top $cell_count $macro_count $area]]
foreach corner $corners {
  foreach {min_max check} $checks {
    lappend lines [format "%s %s %s: worst %.1f ps, total %.1f ps, %s" $top $corner $check \
      [worst_slack -corner $corner -$min_max] [total_negative_slack -corner $corner -$min_max] \
      [worst_path $corner $min_max]]
  }
}

# Read the routed wire length and the router's violation count from the flow's metrics and DRC
# report. A missing file, a missing or repeated figure, or a line that does not parse stops the
# report, because a layout without these figures has not been checked.
if {$stage == "final"} {
  set logs [string map {/results/ /logs/} $results]
  set reports [string map {/results/ /reports/} $results]
  set metrics_file $logs/5_2_route.json
  if {![file exists $metrics_file]} {
    error "sta_report: no routing metrics in $metrics_file"
  }
  set metrics [dict create]
  set metrics_in [open $metrics_file r]
  foreach line [split [read $metrics_in] "\n"] {
    if {[regexp {^\s*[\{\}]?\s*$} $line]} {
      continue
    }
    if {![regexp {^\s*"([^"]+)":\s*("[^"]*"|[-+0-9.eE]+|null|true|false),?\s*$} $line -> key value]} {
      error "sta_report: unparsed line in $metrics_file: $line"
    }
    dict lappend metrics $key $value
  }
  close $metrics_in
  foreach {name key} {wire_length detailedroute__route__wirelength drc detailedroute__route__drc_errors} {
    if {![dict exists $metrics $key] || [llength [dict get $metrics $key]] != 1} {
      error "sta_report: $metrics_file holds no single $key"
    }
    set value [lindex [dict get $metrics $key] 0]
    if {![string is double -strict $value]} {
      error "sta_report: $key in $metrics_file is not a number: $value"
    }
    set route($name) $value
  }

  # Count the violations listed in the router's DRC report
  set drc_file $reports/5_route_drc.rpt
  if {![file exists $drc_file]} {
    error "sta_report: no router DRC report at $drc_file"
  }
  set drc_in [open $drc_file r]
  set drc_listed [regexp -all -line {^\s*violation type:} [read $drc_in]]
  close $drc_in
  if {$drc_listed != $route(drc)} {
    error "sta_report: $drc_file lists $drc_listed violations, the metrics give $route(drc)"
  }
  lappend lines [format "%s: routed wire length %.0f um, %d router DRC violations" $top $route(wire_length) \
    $route(drc)]
}

set out [open $report w]
foreach line $lines {
  puts $out $line
  puts "sta: $line"
}
close $out

# Append the worst paths
foreach corner $corners {
  foreach {min_max check} $checks {
    report_checks -scenes $corner -path_delay $min_max -group_path_count 40 -endpoint_path_count 1 \
      -format end >> $report
    report_checks -scenes $corner -path_delay $min_max -group_path_count 5 -endpoint_path_count 1 \
      -fields {fanout cap slew} -digits 1 >> $report
  }
}
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $report
puts "sta: report in $report"
