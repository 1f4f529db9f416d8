# Repair after the clock tree

set rl_syn_dir [file dirname [file normalize [info script]]]

# Time the ports from the clock tree
source $rl_syn_dir/pnr_ports.tcl

# Report the release of rst_ni through the buffer tree that repair_design built for its load
estimate_parasitics -placement
foreach corner $::env(CORNERS) {
  report_check_types -recovery -removal -corner $corner -digits 1
}

# Repair setup and hold as the flow does, which covers recovery and removal
repair_timing_helper
detailed_placement
check_placement -verbose

# Repair hold once more
source $rl_syn_dir/pnr_hold.tcl

# Report the release of rst_ni after the repair
estimate_parasitics -placement
foreach corner $::env(CORNERS) {
  report_check_types -recovery -removal -corner $corner -digits 1
}
