# Timing of the stitched netlist in one corner, run by make synth-sta.
foreach name {LGN_LIBS LGN_NETLISTS LGN_SDC LGN_DELAY LGN_CORNER LGN_REPORT LGN_PATHS} {
  if { ![info exists ::env($name)] || $::env($name) == "" } {
    puts "Error: $name is not set"
    exit 1
  }
}

foreach lib $::env(LGN_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(LGN_NETLISTS) {
  read_verilog $netlist
}
link_design lgn_llc
read_sdc $::env(LGN_SDC)

set delay $::env(LGN_DELAY)
set report [open $::env(LGN_REPORT) w]
puts $report "== corner $::env(LGN_CORNER) $delay"
close $report

# SUMMARY
report_worst_slack -$delay -digits 1 >> $::env(LGN_REPORT)
report_tns -$delay -digits 1 >> $::env(LGN_REPORT)
set report [open $::env(LGN_REPORT) a]
puts $report "== endpoints"
close $report
report_checks -path_delay $delay -group_path_count 200 -endpoint_path_count 1 \
  -format summary -no_line_splits >> $::env(LGN_REPORT)
set report [open $::env(LGN_REPORT) a]
puts $report "== end"
close $report

# WORST PATHS IN FULL
report_checks -path_delay $delay -group_path_count 10 -fields {fanout capacitance slew} \
  -digits 1 -no_line_splits > $::env(LGN_PATHS)
exit
