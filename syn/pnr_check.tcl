# Routed layout checks

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Read the extracted parasitics of the final step
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "check: no $spef"
  exit 1
}
read_spef $spef

# Refuse a final SDC whose port delays count from the clock port rather than the tree
set sdc_channel [open $::env(RESULTS_DIR)/6_final.sdc r]
set port_delays 0
set from_port 0
foreach line [split [read $sdc_channel] "\n"] {
  if {[regexp {^set_(input|output)_delay } $line]} {
    incr port_delays
    if {[string first -reference_pin $line] < 0} {
      incr from_port
    }
  }
}
close $sdc_channel
if {$port_delays == 0 || $from_port > 0} {
  puts "check: $from_port of $port_delays port delays in 6_final.sdc have no reference pin"
  exit 1
}
puts "check: $port_delays port delays count from the clock tree"

# Write the worst port paths at each corner in full
set port_report $::env(REPORTS_DIR)/rl_ports.rpt
file delete $port_report
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -corner $corner -path_delay $delay -from [all_inputs -no_clocks] \
      -format full_clock_expanded -digits 1 >> $port_report
    report_checks -corner $corner -path_delay $delay -to [all_outputs] \
      -format full_clock_expanded -digits 1 >> $port_report
  }
}

set results [list]
proc record {name value} {
  global results
  lappend results "$name $value"
  puts "check: $name $value"
}

# Count cells and area without fill and tap cells
set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($microns * $microns)}]
}
record cells $cells
record macros $macros
record area [format %.1f $area]

# Count signal nets of two or more pins that carry no wire
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
record signal_nets $signal_nets
record unrouted_nets $unrouted

# Count the router's DRC violations
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_report]} {
  puts "check: no $drc_report"
  exit 1
}
set drc_channel [open $drc_report r]
set drc_lines [split [read $drc_channel] "\n"]
close $drc_channel

# Refuse any line that is not part of a violation, so that a changed format is not read as clean
set violations 0
set boxes 0
set number 0
foreach line $drc_lines {
  incr number
  if {[regexp {^\s*$} $line]} {
    continue
  } elseif {[regexp {^violation type: } $line]} {
    incr violations
  } elseif {[regexp {^\s+bbox = \(} $line]} {
    incr boxes
  } elseif {![regexp {^\s+(srcs|congestion information|comment):} $line]} {
    puts "check: unparsed line $number of $drc_report: $line"
    exit 1
  }
}
if {$boxes != $violations} {
  puts "check: $violations violations but $boxes locations in $drc_report"
  exit 1
}
record drc $violations

# Take the worst setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  record setup_$corner [format %.1f [worst_slack -corner $corner -max]]
  record hold_$corner [format %.1f [worst_slack -corner $corner -min]]
}

# Find the asynchronous set and clear pins, and refuse any that neither a check nor a tie cell
# reaches. The register cells have both a set and a clear pin, and the unused one is tied off.
set sta_recovery_removal_checks_enabled 1
set async_pins [all_registers -async_pins]
set timed 0
set tied 0
set untimed 0
foreach pin $async_pins {
  set slack [get_property $pin slack_max]
  if {[string is double -strict $slack] && $slack < 1e20} {
    incr timed
    continue
  }
  set drivers [lmap driver [get_pins -of_objects [get_nets -of_objects $pin]] {
    expr {[get_property $driver direction] eq "output"
          ? [get_property [get_cells -of_objects $driver] ref_name] : [continue]}
  }]
  if {[llength $drivers] == 1 && [string match TIE* [lindex $drivers 0]]} {
    incr tied
    continue
  }
  incr untimed
  if {$untimed <= 10} {
    puts "check: no recovery check at [get_full_name $pin]"
  }
}
puts "check: $timed asynchronous pins timed, $tied tied off"
if {$timed == 0 || $untimed > 0} {
  puts "check: $untimed of [llength $async_pins] asynchronous pins are neither timed nor tied off"
  exit 1
}
record reset_pins $timed

# Take the worst recovery and removal slack at each corner, and write those paths in full
set reset_report $::env(REPORTS_DIR)/rl_reset.rpt
file delete $reset_report
foreach corner $::env(CORNERS) {
  foreach {name delay} {recovery max removal min} {
    set ends [find_timing_paths -to $async_pins -path_delay $delay -corner $corner \
      -group_path_count 1 -endpoint_path_count 1]
    if {[llength $ends] == 0} {
      puts "check: no $name path at $corner"
      exit 1
    }
    set worst ""
    foreach end $ends {
      set slack [get_property $end slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    record ${name}_$corner [format %.1f $worst]
    report_checks -corner $corner -path_delay $delay -to $async_pins \
      -format full_clock_expanded -fields {fanout slew} -digits 1 >> $reset_report
  }
}

set channel [open $::env(REPORTS_DIR)/rl_check.rpt w]
puts $channel [join $results "\n"]
close $channel
puts "check: done"
exit 0
