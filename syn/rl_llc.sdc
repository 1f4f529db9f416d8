# Rurutu-LLC timing constraints (units: ps)

set clock_period 3000
set setup_uncertainty 60
set hold_uncertainty 20
set input_max 900
set input_min 100
set output_max 900
set output_min 100

# Create the block clock
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]

# Give hold a smaller margin, because period jitter does not apply to a hold check on the
# same edge
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# Constrain every port with separate minimum and maximum delays. They count from the clock at
# the neighbouring units' registers, which is the ideal edge until a clock tree is built, and
# after that the layout counts them from a register of median clock latency inside the unit.
# The delays of rst_ni time recovery and removal at every asynchronous clear pin, because the
# reset is released synchronously to clk_i and reaches every register on the same edge.
set_input_delay -clock clk -max $input_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $input_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
