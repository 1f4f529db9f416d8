# Repair after the clock tree

set rl_syn_dir [file dirname [file normalize [info script]]]

# Time the ports from the clock tree
source $rl_syn_dir/pnr_ports.tcl

# Repair setup and hold as the flow does
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose

# Repair hold once more
source $rl_syn_dir/pnr_hold.tcl
