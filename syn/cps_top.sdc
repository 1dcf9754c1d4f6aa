# Core clock of 533 MHz; times in picoseconds
set clock_period 1875
create_clock -name core_clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clk]

# PORT CLOCK
# The link layers, the safety island and the gPTP counter hang off the same
# chip clock tree as the switch, so their registers see the edge when ours do,
# at the fast corner as at the slow one. Port delays therefore count from the
# clock's arrival at one of our own registers, and the core clock's
# uncertainty covers the skew between that leaf and the neighbour's. A virtual
# clock with a fixed latency cannot follow the corners: 200 ps, the latest
# leaf at the slow corner, lay about 100 ps behind the leaves at the fast
# corner (which cps_rx reaches at 98 ps), and outputs missed hold there. With
# ideal clocks, as in synthesis, the reference is the clock itself.
set register_clocks [lsort [lmap pin [all_registers -clock_pins] {get_full_name $pin}]]
set port_reference [get_pins [lindex $register_clocks 0]]

# PORT DELAYS
# The neighbour spends 40 % of the period on each side of a port. The least
# delay is the fastest clock-to-output of its register and a short wire.
set input_max [expr {0.40 * $clock_period}]
set input_min 50
set output_max [expr {0.40 * $clock_period}]
set output_min 50

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock core_clk -reference_pin $port_reference -max $input_max $data_inputs
set_input_delay -clock core_clk -reference_pin $port_reference -min $input_min $data_inputs
set_output_delay -clock core_clk -reference_pin $port_reference -max $output_max [all_outputs]
set_output_delay -clock core_clk -reference_pin $port_reference -min $output_min [all_outputs]
