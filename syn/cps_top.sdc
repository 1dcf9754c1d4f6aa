# Core clock of 533 MHz; times in picoseconds
set clock_period 1875
create_clock -name core_clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clk]

# PORT CLOCK
# The link layers, the safety island and the gPTP counter hang off the same
# chip clock tree as the switch, so their registers see the edge about as late
# as ours do. Ports are timed against a virtual clock with that insertion
# delay, taken as the latest leaf of our own tree. Hold repair covers what is
# left at each corner. Without it every input is held against the whole tree.
set neighbour_latency 200
create_clock -name port_clk -period $clock_period
set_clock_latency -source $neighbour_latency [get_clocks port_clk]
set_clock_uncertainty 50 [get_clocks port_clk]

# PORT DELAYS
# The neighbour spends 40 % of the period on each side of a port. The least
# delay is the fastest clock-to-output of its register and a short wire.
set input_max [expr {0.40 * $clock_period}]
set input_min 50
set output_max [expr {0.40 * $clock_period}]
set output_min 50

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock port_clk -max $input_max $data_inputs
set_input_delay -clock port_clk -min $input_min $data_inputs
set_output_delay -clock port_clk -max $output_max [all_outputs]
set_output_delay -clock port_clk -min $output_min [all_outputs]
