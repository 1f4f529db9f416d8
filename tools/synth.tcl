# Slow-corner synthesis of one build

# Fetch a setting that tools.mk must pass
proc need_env {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts stderr "synth: $name is not set"
    exit 2
  }
  return $::env($name)
}

# Print progress as the run goes
proc say {text} {
  puts "synth: $text"
  flush stdout
}

if {[llength $argv] != 3} {
  puts stderr "synth: expected TOP FILE_LIST OUT_DIR, got '$argv'"
  exit 2
}
lassign $argv top file_list out_dir

# Read the file list
set sources {}
set list_channel [open $file_list r]
foreach line [split [read $list_channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {![file exists $line]} {
    puts stderr "synth: $file_list names a missing file $line"
    exit 2
  }
  lappend sources $line
}
close $list_channel
say "$top from [llength $sources] files in $file_list"

# Check every input before the long run
set cell_libs [need_env SYNTH_CELL_LIBS]
set macro_libs [need_env SYNTH_MACRO_LIBS]
set lefs [need_env SYNTH_LEFS]
set rc_file [need_env SYNTH_RC]
set sdc_file [need_env SYNTH_SDC]
foreach input [concat $cell_libs $macro_libs $lefs [list $rc_file $sdc_file]] {
  if {![file readable $input]} {
    puts stderr "synth: cannot read $input"
    exit 2
  }
}
file mkdir $out_dir

# Read cells first, since the first library sets the time unit (ps); macros last
read_liberty $cell_libs
read_liberty $macro_libs
set_dont_use [need_env SYNTH_DONT_USE]
read_lef $lefs
flow_source $rc_file

# Read the design with the macro wrappers enabled
set rtl_options [list -top $top]
foreach define [need_env SYNTH_DEFINES] {
  lappend rtl_options -define $define
}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach parameter $::env(SYNTH_PARAMETERS) {
    lappend rtl_options -parameter $parameter
  }
}
read_rtl {*}$rtl_options $sources

# Keep every register in the polarity of the text, for equivalence checks
set_design_rules -same_polarity
set_reset_inputs [need_env SYNTH_RESET]

# Keep the named units as levels where asked, so that paths name the units they cross
if {[info exists ::env(SYNTH_KEEP_UNITS)] && [string trim $::env(SYNTH_KEEP_UNITS)] ne ""} {
  set_keep_hierarchy -in_place {*}$::env(SYNTH_KEEP_UNITS)
}

# Buffer wide macro data and enable nets here, so the reports show them driven. Aim at nine
# tenths of the period: the layout estimate counts the wide nets that it leaves to layout as
# buffered, while the static report times them unbuffered, so a build that spends all its
# spare time on the estimate misses in the static report wherever such nets lie.
set_layout_estimate -figures {pin_trees 16 aim 0.9}
set_thread_count [need_env SYNTH_THREADS]
read_sdc $sdc_file

# Keep the stage files where an equivalence check will want them as hints
set synth_options [list -effort [need_env SYNTH_EFFORT]]
if {[info exists ::env(SYNTH_STAGES)] && [string trim $::env(SYNTH_STAGES)] ne ""} {
  lappend synth_options -stages $::env(SYNTH_STAGES)
}
say "synthesizing $top"
synthesize {*}$synth_options

# Write the netlist and reports
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_worst_slack -max -digits 1 > $out_dir/slack.rpt
report_tns -max -digits 1 >> $out_dir/slack.rpt
report_checks -path_count 10 -format end -digits 1 > $out_dir/paths.rpt
report_checks -path_count 10 -digits 1 > $out_dir/timing.rpt
report_checks -from [get_ports [need_env SYNTH_RESET]] -digits 1 > $out_dir/reset.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_check_types > $out_dir/design_rules.rpt
report_checks -slack_max 0 -path_count 1000000 -format end -digits 1 > $out_dir/failing.rpt

# Group failing endpoints by start and end register, without bit indexes
proc path_group {name} {
  regsub -all {\$_[A-Z0-9_]+_} $name {} name
  regsub {/[A-Za-z_]+(\[[0-9]+\])?$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

# Write the worst path of each of the first 20 groups in full
set groups [dict create]
set failing_channel [open $out_dir/failing.rpt r]
foreach line [split [read $failing_channel] "\n"] {
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> endpoint slack startpoint]} {
    continue
  }
  set key "[path_group $startpoint] -> [path_group $endpoint]"
  if {![dict exists $groups $key] && [dict size $groups] < 20} {
    dict set groups $key [list $endpoint $slack]
  }
}
close $failing_channel
if {[worst_slack -max] < 0 && [dict size $groups] == 0} {
  puts stderr "synth: negative slack but no failing endpoint parsed from failing.rpt"
  exit 1
}
set group_channel [open $out_dir/groups.rpt w]
dict for {key value} $groups {
  puts $group_channel "[lindex $value 1] $key"
}
close $group_channel
# Report each group's worst path
set group_paths [open $out_dir/groups_full.rpt w]
puts $group_paths "Worst path of each failing group"
close $group_paths
dict for {key value} $groups {
  set target [get_pins -quiet [list [lindex $value 0]]]
  if {[llength $target] == 0} {
    set target [get_ports -quiet [list [lindex $value 0]]]
  }
  if {[llength $target] == 0} {
    puts stderr "synth: cannot find endpoint [lindex $value 0]"
    exit 1
  }
  report_checks -to $target -digits 1 >> $out_dir/groups_full.rpt
}

# Count cells and macros by kind
set macro_count [dict create]
set cell_total 0
foreach cell [get_cells *] {
  incr cell_total
  set reference [get_property $cell ref_name]
  if {[string match fake* $reference]} {
    dict incr macro_count $reference
  }
}
set count_channel [open $out_dir/macros.rpt w]
puts $count_channel "cells $cell_total"
dict for {kind count} $macro_count {
  puts $count_channel "$kind $count"
}
close $count_channel

# Summarize the run
set worst [worst_slack -max]
say "cells $cell_total, worst setup slack $worst ps"
say "macros $macro_count"
say "reports in $out_dir"
