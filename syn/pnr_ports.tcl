# Port timing from the clock tree

# Find the register clock pin of median latency at the slow corner
worst_slack -max
set sinks {}
foreach pin [all_registers -clock_pins] {
  set latency [get_property $pin arrival_max_rise]
  if {[string is double -strict $latency]} {
    lappend sinks [list $latency $pin]
  }
}
if {[llength $sinks] == 0} {
  puts "ports: no register clock pin has a clock arrival"
  exit 1
}
set sinks [lsort -real -index 0 $sinks]
lassign [lindex $sinks [expr {[llength $sinks] / 2}]] latency reference

# Count every port delay from that pin instead of the edge at the clock port. A clock latency on
# a virtual clock would be one figure for both corners, while this follows the tree at each.
set sdc_copy $::env(OBJECTS_DIR)/rl_ports_before.sdc
write_sdc -no_timestamp $sdc_copy
set channel [open $sdc_copy r]
set lines [split [read $channel] "\n"]
close $channel

# Remove the old delays first, because a delay with a reference pin is kept beside one without
# on the same clock, and the tighter of the two would still apply
foreach clock [all_clocks] {
  unset_input_delay -clock $clock [all_inputs -no_clocks]
  unset_output_delay -clock $clock [all_outputs]
}
set moved 0
foreach line $lines {
  if {![regexp {^set_(input|output)_delay } $line]} {
    continue
  }
  if {[string first -reference_pin $line] >= 0} {
    eval $line
    continue
  }
  set at [string last " \[get_ports " $line]
  if {$at < 0} {
    puts "ports: cannot read '$line'"
    exit 1
  }
  eval "[string range $line 0 [expr {$at - 1}]] -reference_pin \$reference[string range $line $at end]"
  incr moved
}
if {$moved == 0} {
  puts "ports: no port delay in the constraints"
  exit 1
}
puts [format "ports: %d port delays count from %s, %.1f ps at the slow corner (median of %d\
  clock pins, %.1f ps to %.1f ps)" $moved [get_full_name $reference] $latency [llength $sinks] \
  [lindex $sinks 0 0] [lindex $sinks end 0]]
