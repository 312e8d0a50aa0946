# Timing report for a synthesized or routed netlist

# Stop with an error status, so that make fails
proc fail {message} {
  puts "sta: error: $message"
  exit 1
}

set stage $::env(NRV_STAGE)
set report $::env(NRV_REPORT)

# Collect the first lines of every synthesis report into one table
if {$stage == "summary"} {
  set rows {}
  set negative_runs {}
  set violation_notes {}
  foreach path $::env(NRV_REPORTS) {
    if {![file exists $path]} {
      fail "missing report $path"
    }
    set in [open $path r]
    set cells_line [gets $in]
    set models_line [gets $in]
    set setup_line [gets $in]
    set body [read $in]
    close $in
    set run [regsub {_384_synth\.rpt$} [file tail $path] {}]
    if {![regexp {^(\S+): (\d+) cells \((\d+) macros, (\d+) unit instances\), area ([0-9.]+) um2, (\d+) of (\d+) endpoints untimed$} \
          $cells_line -> top cells macros units area untimed endpoints]} {
      fail "unparsed cell line in $path: $cells_line"
    }
    if {![regexp {^\S+ models: (.*)$} $models_line]} {
      fail "unparsed model line in $path: $models_line"
    }
    if {![regexp {^\S+ WC setup: worst (-?[0-9.]+) ps, total (-?[0-9.]+) ps, (.*)$} \
          $setup_line -> worst total path]} {
      fail "unparsed setup line in $path: $setup_line"
    }
    if {$untimed > 0} {
      fail "$untimed of $endpoints endpoints of $run are untimed"
    }
    if {[regexp {Drivers of slew and capacitance violations\n\n((?:[^\n]+\n)+)} $body -> driver_lines]} {
      set driver_count [llength [regexp -all -inline -line {^\S.*$} $driver_lines]]
      set register_count [llength [regexp -all -inline -line {^register } $driver_lines]]
      lappend violation_notes "$run: $driver_count drivers, $register_count of them registers"
    }
    lappend rows [format "%-24s %9d %6d %6d %11.1f %10.1f %12.1f  %s" \
      $run $cells $macros $units $area $worst $total $path]
    if {$worst < 0} {
      lappend negative_runs $run
    }
  }
  set out [open $report w]
  puts $out [format "%-24s %9s %6s %6s %11s %10s %12s  %s" \
    run cells macros units "area um2" "WNS ps" "TNS ps" "worst path"]
  foreach row $rows {
    puts $out $row
  }
  foreach note $violation_notes {
    puts $out "slew or capacitance violations: $note"
  }
  close $out

  # Fail on negative setup slack once the table is written
  if {[llength $negative_runs] > 0} {
    fail "negative setup slack at the slow corner in [join $negative_runs {, }]"
  }
  exit 0
}

# Count the signal nets of a routed database that have no wire. This stage
# runs in openroad, because OpenSTA does not read the routing.
if {$stage == "nets"} {
  read_db $::env(NRV_RESULTS)/6_final.odb
  set total 0
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    incr total
    if {[$net getWire] == "NULL"} {
      incr unrouted
    }
  }
  set out [open $report w]
  puts $out [format "%s: %d of %d signal nets routed, %d unrouted" $::env(NRV_TOP) [expr {$total - $unrouted}] \
    $total $unrouted]
  close $out
  puts "sta: $total signal nets, $unrouted unrouted"
  exit 0
}

# Collect the header lines of the layout reports into one table. Every run
# must be there with every line, and the table lists each run before the
# release checks stop on the first violation.
if {$stage == "pnr-summary"} {
  set number {(-?[0-9.]+)}
  set patterns [list \
    cells "^(\\S+): (\\d+) cells \\((\\d+) macros, 0 unit instances\\), area $number um2, (\\d+) of (\\d+) endpoints untimed\$" \
    models {^\S+ models: none$} \
    wc_setup "^\\S+ WC setup: worst $number ps, total $number ps, " \
    wc_hold "^\\S+ WC hold: worst $number ps, total $number ps, " \
    bc_setup "^\\S+ BC setup: worst $number ps, total $number ps, " \
    bc_hold "^\\S+ BC hold: worst $number ps, total $number ps, " \
    clock "^\\S+: clock latency at (\\d+) register and macro pins, BC median $number ps \\($number to $number\\), WC median $number ps \\($number to $number\\)\$" \
    route "^\\S+: routed wire length $number um, (\\d+) router DRC violations\$" \
    nets {^\S+: (\d+) of (\d+) signal nets routed, (\d+) unrouted$} \
    run "^\\S+: peak memory (\\d+) MB in (\\S+), run time $number min over (\\d+) stages\$"]
  # Hold slack kept in the assembled core against the skew between unit clock pins
  set core_hold_margin 10.0
  set rows {}
  set violations {}
  foreach path $::env(NRV_REPORTS) {
    set run [regsub {_(final|core)\.rpt$} [file tail $path] {}]
    if {![file exists $path]} {
      lappend violations "$run: no layout report ($path)"
      continue
    }
    set in [open $path r]

    # The assembled core has timing lines only
    set core [string match *_core.rpt $path]
    set sections $patterns
    if {$core} {
      set sections [lrange $patterns 0 13]
    }
    foreach {section pattern} $sections {
      if {[gets $in line] < 0} {
        fail "$path ends before its $section line"
      }
      set fields [regexp -inline -- $pattern $line]
      if {[llength $fields] == 0} {
        fail "unparsed $section line in $path: $line"
      }
      set value($section) [lrange $fields 1 end]
    }

    # Check the hold slack of every pair of units in the core less the skew
    # by which the launching unit's clock median trails the capturing one's,
    # because the balance cells stand for a core tree that brings every unit
    # to one latency
    if {$core} {
      set pair_count [dict create WC 0 BC 0]
      while {[gets $in line] >= 0} {
        if {![regexp {^\S+ (WC|BC) hold from (\S+) to (\S+): worst (-?[0-9.]+) ps, clock medians (-?[0-9.]+) ps and\
              (-?[0-9.]+) ps, } $line -> corner from to worst launch capture]} {
          continue
        }
        dict incr pair_count $corner
        set skew [expr {max(0.0, $launch - $capture)}]
        if {$worst - $skew < $core_hold_margin} {
          lappend violations [format "%s: %s hold from %s to %s %.1f ps, less %.1f ps of clock skew, under the %.1f ps\
            that the assembled core keeps" $run $corner $from $to $worst $skew $core_hold_margin]
        }
      }
      dict for {corner count} $pair_count {
        if {$count == 0} {
          fail "$path has no hold line between units at corner $corner"
        }
      }
    }
    close $in
    lassign $value(cells) top cells macros area untimed endpoints
    if {$core} {
      lassign {- - - - -} wire drc unrouted memory minutes
    } else {
      lassign $value(route) wire drc
      lassign $value(nets) routed nets unrouted
      lassign $value(run) memory memory_stage minutes stages
    }
    if {$untimed > 0} {
      lappend violations "$run: $untimed of $endpoints endpoints untimed"
    }
    if {!$core && $drc > 0} {
      lappend violations "$run: $drc router DRC violations"
    }
    if {!$core && $unrouted > 0} {
      lappend violations "$run: $unrouted of $nets signal nets unrouted"
    }
    set slacks {}
    foreach check {wc_setup wc_hold bc_setup bc_hold} {
      lassign $value($check) worst total
      if {$worst < 0} {
        lappend violations "$run: [string map {_ { }} $check] worst slack $worst ps"
      } elseif {$core && [string match *_hold $check] && $worst < $core_hold_margin} {
        lappend violations "$run: [string map {_ { }} $check] worst slack $worst ps, under the\
          $core_hold_margin ps that the assembled core keeps"
      }
      lappend slacks $worst $total
    }
    lassign $value(clock) sinks latency latency_min latency_max
    if {!$core} {
      set wire [format %.0f $wire]
      set memory [format %d $memory]
      set minutes [format %.1f $minutes]
    }
    lappend rows [format "%-24s %7d %3d %9.1f %9s %4s %5s %8.1f %9.1f %7.1f %7.1f %8.1f %9.1f %7.1f %7.1f %6.1f %6.1f %6s %6s" \
      $run $cells $macros $area $wire $drc $unrouted {*}$slacks $latency [expr {$latency_max - $latency_min}] \
      $memory $minutes]
  }
  set out [open $report w]
  puts $out [format "%-24s %7s %3s %9s %9s %4s %5s %8s %9s %7s %7s %8s %9s %7s %7s %6s %6s %6s %6s" \
    run cells mac "area um2" "wire um" drc open "WC setup" "TNS" "WC hold" "TNS" "BC setup" "TNS" \
    "BC hold" "TNS" "clk" "spread" "MB" "min"]
  foreach row $rows {
    puts $out $row
  }
  puts $out "Slack and total negative slack in ps, median clock latency at the register and macro pins and its spread at\
    the fast corner in ps, peak memory of the worst stage in MB, run time in minutes."
  foreach violation $violations {
    puts $out "violation: $violation"
  }
  close $out
  if {[llength $violations] > 0} {
    fail "[llength $violations] layout violations, see $report"
  }
  exit 0
}

set results $::env(NRV_RESULTS)
set top $::env(NRV_TOP)

# Describe the worst path of one corner in a line
proc worst_path {corner min_max} {
  set path_end [lindex [find_timing_paths -path_delay $min_max -scenes $corner -group_path_count 1] 0]
  return [describe_path $path_end]
}

# Find the launching pin in the pins of a path, past any clock network
proc launch_index {pins} {
  for {set index 0} {$index < [llength $pins]} {incr index} {
    if {[get_property [lindex $pins $index] is_register_clock]} {
      return $index
    }
  }
  return [expr {[llength $pins] - 1}]
}

# Give the slack and description of the worst hold path of one corner from
# each unit instance into each other, among the four worst paths of every
# endpoint that the instance's outputs reach
proc hold_between_units {corner instances} {
  set pairs [dict create]
  foreach from $instances {
    set outputs [get_pins -quiet -of_objects [get_cells $from] -filter "direction == output"]
    if {[llength $outputs] == 0} {
      fail "unit instance $from has no output pin"
    }
    foreach path_end [find_timing_paths -path_delay min -scenes $corner -through $outputs \
        -group_path_count 100000 -endpoint_path_count 4 -sort_by_slack] {
      set to [lindex [split [get_full_name [$path_end pin]] /] 0]
      if {$to == $from || [lsearch -exact $instances $to] < 0 || [dict exists $pairs "$from $to"]} {
        continue
      }
      set pins [[$path_end path] pins]
      if {[lindex [split [get_full_name [lindex $pins [launch_index $pins]]] /] 0] != $from} {
        continue
      }
      dict set pairs "$from $to" [list [expr {[$path_end slack] * 1e12}] [describe_path $path_end]]
    }
  }
  if {[dict size $pairs] == 0} {
    fail "no path between units at corner $corner"
  }
  return $pairs
}

# Describe a path by its launching pin, endpoint and logic depth
proc describe_path {path_end} {
  set pins [[$path_end path] pins]
  set start_index [launch_index $pins]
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

# Collect the capture clock latency in ps of every register and macro check at
# one corner, by the top-level instance that holds it
proc clock_latencies {corner min_max} {
  set latencies [dict create]
  foreach path_end [find_timing_paths -path_delay $min_max -scenes $corner -group_path_count 100000000 \
      -endpoint_path_count 1] {
    if {[$path_end is_check]} {
      set owner [lindex [split [get_full_name [$path_end pin]] /] 0]
      dict lappend latencies $owner [expr {[$path_end target_clk_delay] * 1e12}]
    }
  }
  return $latencies
}

# Give the count, median, least and greatest of a list of latencies
proc spread {values} {
  if {[llength $values] == 0} {
    fail "no register clock pin to measure"
  }
  set sorted [lsort -real $values]
  return [list [llength $sorted] [lindex $sorted [expr {[llength $sorted] / 2}]] [lindex $sorted 0] \
    [lindex $sorted end]]
}

# Read libraries per corner
if {$stage == "final" || $stage == "core"} {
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

# Read the timing models of the units below a glue level
set models {}
if {[info exists ::env(NRV_MODELS)]} {
  set models $::env(NRV_MODELS)
}
set model_cells {}
foreach model $models {
  if {![file exists $model]} {
    fail "missing unit model $model"
  }
  read_liberty -corner WC $model
  lappend model_cells [file rootname [file tail $model]]
}

# Read the netlist and its constraints
if {$stage == "core"} {
  # Assemble the core from its glue and the routed units, each with its own
  # clock tree and parasitics, and time it against the core's own ports
  read_verilog $::env(NRV_GLUE)
  foreach unit_results $results {
    read_verilog $unit_results/6_final.v
  }
  link_design $top
  read_sdc $::env(NRV_SDC)
  set_propagated_clock [all_clocks]
  set clock_pieces {}
  set unit_instances {}
  foreach unit_results $results {
    set module [regsub {_\d+$} [file tail [file dirname $unit_results]] {}]
    set instances [get_cells -filter "ref_name == $module" *]
    if {[llength $instances] == 0} {
      fail "no instance of $module in $top"
    }
    foreach cell $instances {
      set instance [get_full_name $cell]
      read_spef -path $instance $unit_results/6_final.spef

      # Find the core net on the unit's clock pin and the balance cell that drives it
      set clock_net [get_full_name [get_nets -of_objects [get_pins $instance/clk]]]
      set driver ""
      if {$clock_net != "clk"} {
        set drivers [sta::net_driver_pins [get_nets $clock_net]]
        if {[llength $drivers] != 1} {
          fail "clock net $clock_net of $instance has [llength $drivers] drivers"
        }
        set driver [get_full_name [lindex $drivers 0]]
      }
      lappend clock_pieces $instance=$unit_results/6_final.spef=$clock_net=$driver
      lappend unit_instances $instance
    }
  }

  # Join the units' clock port nets into the core's clock nets. Read with a
  # path, a net that reaches a unit port loses its wire, and the clock would
  # reach every unit about 20 ps early by a different amount.
  set clock_spef [file rootname $report]_clock.spef
  if {[catch {exec python3 [file dirname [info script]]/core_clock.py spef $clock_spef $top clk \
        {*}$clock_pieces} message]} {
    fail "clock nets not joined: $message"
  }
  puts $message
  read_spef $clock_spef
} elseif {$stage == "final"} {
  read_verilog $results/6_final.v
  link_design $top
  read_sdc $results/6_final.sdc
  read_spef $results/6_final.spef
} else {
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

# Count cells and area, leaving out fill and tap cells and the units below,
# and stop on any instance that has neither a netlist nor a model
set cell_count 0
set macro_count 0
set unit_count 0
set area 0.0
foreach inst [get_cells -hierarchical *] {
  set cell [get_property $inst ref_name]
  if {[lsearch -exact $model_cells $cell] >= 0} {
    incr unit_count
    continue
  }
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  if {[catch {get_property [get_property $inst liberty_cell] area} cell_area]
      || $cell_area == ""} {
    fail "no netlist or timing model for [get_full_name $inst] ($cell)"
  }
  if {[regexp {^(FILLER|TAPCELL|DECAP)} $cell]} {
    continue
  }
  incr cell_count
  if {[regexp {^fake} $cell]} {
    incr macro_count
  }
  set area [expr {$area + $cell_area}]
}

# Every register and output must be timed
set endpoints [llength [find_timing_paths -unconstrained -path_delay max -group_path_count 10000000 \
  -endpoint_path_count 1]]
set unconstrained [expr {$endpoints - [llength [find_timing_paths -path_delay max \
  -group_path_count 10000000 -endpoint_path_count 1]]}]

# Write the summary
set checks {max setup}
if {$stage == "final" || $stage == "core"} {
  lappend checks min hold
}
set lines [list [format "%s: %d cells (%d macros, %d unit instances), area %.1f um2, %d of %d endpoints untimed" \
  $top $cell_count $macro_count $unit_count $area $unconstrained $endpoints]]
set model_notes [expr {[llength $model_cells] > 0 ? [join $model_cells {, }] : "none"}]
lappend lines "$top models: $model_notes"
foreach corner $corners {
  foreach {min_max check} $checks {
    set worst [worst_slack -corner $corner -$min_max]
    if {![string is double -strict $worst] || abs($worst) > 1e20} {
      fail "no timed $check path at corner $corner"
    }
    lappend lines [format "%s %s %s: worst %.1f ps, total %.1f ps, %s" $top $corner $check \
      $worst [total_negative_slack -corner $corner -$min_max] [worst_path $corner $min_max]]
  }
}

# Report the clock latency at the register and macro pins, and in the core that of
# every unit with the balance cells ahead of it
if {$stage == "final" || $stage == "core"} {
  set fast [clock_latencies BC min]
  set slow [clock_latencies WC max]
  set all_fast [concat {*}[dict values $fast]]
  set all_slow [concat {*}[dict values $slow]]
  lappend lines [format "%s: clock latency at %d register and macro pins, BC median %.1f ps (%.1f to\
    %.1f), WC median %.1f ps (%.1f to %.1f)" $top {*}[spread $all_fast] {*}[lrange [spread $all_slow] 1 end]]
  if {$stage == "core"} {
    foreach instance $unit_instances {
      if {![dict exists $fast $instance] || ![dict exists $slow $instance]} {
        fail "no register clock pin of $instance timed"
      }
      set balance [llength [get_cells -quiet ${instance}_clk_buf*]]
      lappend lines [format "%s: %s clock after %d balance cells at %d register and macro pins, BC median %.1f ps\
        (%.1f to %.1f), WC median %.1f ps (%.1f to %.1f)" $top $instance $balance \
        {*}[spread [dict get $fast $instance]] {*}[lrange [spread [dict get $slow $instance]] 1 end]]
    }
    # Give each pair's hold slack with both clock medians, so that the
    # summary can take back the skew that the balance cells leave
    foreach corner $corners {
      set latencies [expr {$corner == "BC" ? $fast : $slow}]
      dict for {pair found} [hold_between_units $corner $unit_instances] {
        lassign $pair from to
        lassign $found slack path
        lappend lines [format "%s %s hold from %s to %s: worst %.1f ps, clock medians %.1f ps and %.1f ps, %s" \
          $top $corner $from $to $slack [lindex [spread [dict get $latencies $from]] 1] \
          [lindex [spread [dict get $latencies $to]] 1] $path]
      }
    }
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

  # Take the routed net count from the openroad pass over the same run
  if {![file exists $::env(NRV_NETS)]} {
    fail "no routed net count at $::env(NRV_NETS)"
  }
  set nets_in [open $::env(NRV_NETS) r]
  lappend lines [gets $nets_in]
  close $nets_in

  # Sum the run time and find the peak memory over the flow's stage logs
  set peak 0
  set peak_stage none
  set minutes 0.0
  set stages 0
  foreach log [lsort [glob -nocomplain $logs/*.log]] {
    set log_in [open $log r]
    set log_text [read $log_in]
    close $log_in
    if {![regexp {Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB} $log_text -> \
          hours mins secs kb]} {
      fail "no run time and peak memory in $log"
    }
    if {$hours == ""} {
      set hours 0
    }
    set minutes [expr {$minutes + $hours * 60 + [scan $mins %d] + $secs / 60.0}]
    incr stages
    if {$kb > $peak} {
      set peak $kb
      set peak_stage [file rootname [file tail $log]]
    }
  }
  if {![file exists $logs/6_report.log]} {
    fail "no final report log in $logs"
  }
  lappend lines [format "%s: peak memory %d MB in %s, run time %.1f min over %d stages" $top [expr {$peak / 1024}] \
    $peak_stage $minutes $stages]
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
sta::redirect_string_begin
report_check_types -max_slew -max_capacitance -max_fanout -violators
set violators [sta::redirect_string_end]
set out [open $report a]
puts -nonewline $out $violators

# Name the driver of every slew or capacitance violation, whether it is a
# register, and how many macro pins it drives
set drivers [dict create]
set section ""
foreach line [split $violators "\n"] {
  if {[regexp {^max (slew|capacitance|fanout)} $line -> section]} {
    continue
  }
  if {$section == "fanout" || ![regexp {^(\S+)\s.*VIOLATED} $line -> name]} {
    continue
  }
  # A port's net carries the port's name, and get_nets takes no port object
  set pin [get_pins -quiet $name]
  if {[llength $pin] > 0} {
    set net [get_nets -quiet -of_objects $pin]
  } else {
    set net [get_nets -quiet $name]
  }
  if {[llength $net] == 0} {
    continue
  }
  foreach driver [sta::net_driver_pins $net] {
    dict set drivers [get_full_name $driver] $net
  }
}
puts $out "\nDrivers of slew and capacitance violations\n"
set registers [dict create]
if {[dict size $drivers] > 0} {
  foreach inst [all_registers -cells] {
    dict set registers [get_full_name $inst] 1
  }
}
dict for {driver net} $drivers {
  set kind port
  set cell_name ""
  set pin [get_pins -quiet $driver]
  if {[llength $pin] > 0} {
    set inst [get_cells -of_objects $pin]
    set cell_name [get_property $inst ref_name]
    set kind logic
    if {[dict exists $registers [get_full_name $inst]]} {
      set kind register
    } elseif {[lsearch -exact $model_cells $cell_name] >= 0} {
      set kind unit
    }
  }
  set loads [get_pins -quiet -of_objects $net -filter "direction == input"]
  set macro_loads 0
  foreach load $loads {
    if {[regexp {^fake} [get_property [get_cells -of_objects $load] ref_name]]} {
      incr macro_loads
    }
  }
  puts $out [format "%-8s %-22s %5d loads %4d macro pins  %s" $kind $cell_name [llength $loads] $macro_loads \
    $driver]
}
close $out

# List the nets with more than 256 loads, because before placement their
# missing buffer trees are only partly visible in the slack
if {$stage != "final"} {
  set fanouts {}
  foreach net [get_nets *] {
    set loads [llength [get_pins -quiet -of_objects $net -filter "direction == input"]]
    if {$loads > 256} {
      lappend fanouts [list [get_full_name $net] $loads]
    }
  }
  set out [open $report a]
  puts $out "\nNets with more than 256 loads\n"
  foreach entry [lsort -integer -decreasing -index 1 $fanouts] {
    puts $out [format "%7d  %s" [lindex $entry 1] [lindex $entry 0]]
  }
  close $out
}
puts "sta: report in $report"

# Write the timing model that the level above reads
if {[info exists ::env(NRV_MODEL_OUT)]} {
  write_timing_model -scene WC -library_name $::env(NRV_MODEL_NAME) -cell_name $::env(NRV_MODEL_NAME) \
    $::env(NRV_MODEL_OUT)
  puts "sta: model in $::env(NRV_MODEL_OUT)"
}
