# SETTINGS
set top $env(SYNTH_TOP)
set out $env(SYNTH_OUT)
set sdc $env(SYNTH_SDC)
set liberty_files $env(SYNTH_LIBS)
set dont_use $env(SYNTH_DONT_USE)
set defines $env(SYNTH_DEFINES)
set threads $env(SYNTH_THREADS)
set units $env(SYNTH_UNITS)

# File lists hold one source or -f LIST a line, relative to the checkout
proc list_sources {list_file} {
  set sources {}
  set handle [open $list_file]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*|#.*} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[lindex $line 0] eq "-f"} {
      lappend sources {*}[list_sources [lindex $line 1]]
    } elseif {[string match "+define+*" $line]} {
      continue
    } else {
      lappend sources $line
    }
  }
  close $handle
  return $sources
}

# LIBRARIES
set_thread_count $threads
foreach liberty $liberty_files {
  read_liberty $liberty
}
foreach pattern $dont_use {
  set_dont_use -quiet $pattern
}

# DESIGN
set rtl_options [list -top $top]
foreach define $defines {
  lappend rtl_options -define $define
}
read_rtl {*}$rtl_options {*}[list_sources $env(SYNTH_FILES)]
set_reset_inputs rst_n
set_design_rules -same_polarity
read_sdc $sdc

# BUILD
# The stages and the reference guide the equivalence check of the netlist.
synthesize -stages $out/stages
write_netlist $out/$top.v
write_reference -findings $out/reference.findings $out/reference.v

# REPORTS
report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_worst_slack -max -digits 1 > $out/worst_slack.rpt
report_tns -max -digits 1 > $out/tns.rpt
report_checks -group_path_count 40000 -format end -digits 1 > $out/endpoints.rpt
report_checks -from [all_inputs] -group_path_count 5 -format end -digits 1 > $out/inputs.rpt
report_checks -to [all_outputs] -group_path_count 5 -format end -digits 1 > $out/outputs.rpt
report_checks -from [all_inputs] -format full -digits 1 > $out/input_path.rpt
report_checks -to [all_outputs] -format full -digits 1 > $out/output_path.rpt
report_checks -group_path_count 10 -format full -digits 1 > $out/paths.rpt
foreach unit $units {
  report_checks -from "*$unit.*" -group_path_count 3 -format end -digits 1 > $out/from_$unit.rpt
  report_checks -to "*$unit.*" -group_path_count 3 -format end -digits 1 > $out/to_$unit.rpt
}
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_memories > $out/memories.rpt
report_check_types -digits 1 > $out/design_rules.rpt

# Enables of the clock gates, checked by the library against the rising edge
if {[catch {report_checks -to [get_pins -hierarchical */ENA] -group_path_count 8 -format full -digits 1 > $out/clock_gates.rpt} message]} {
  set handle [open $out/clock_gates.rpt w]
  puts $handle "no clock gate enable timed: $message"
  close $handle
}
