# LIBRARIES AND NETLIST
foreach liberty $env(CHECK_LIBS) {
  read_liberty $liberty
}
read_verilog $env(CHECK_NETLIST)
link_design $env(CHECK_TOP)
read_sdc $env(CHECK_SDC)

# PORTS WITHOUT DELAYS AND UNTIMED ENDPOINTS
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock

# SETUP AND HOLD
report_wns -digits 1
report_tns -digits 1
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_checks -path_delay max -group_path_count 5 -format end
