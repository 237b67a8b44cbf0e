# Timing of one synthesized netlist in one corner, run by make synth-sta.
foreach name {LGN_LIBS LGN_NETLIST LGN_DESIGN LGN_SDC LGN_DELAY LGN_CORNER LGN_REPORT LGN_PATHS} {
  if { ![info exists ::env($name)] || $::env($name) == "" } {
    puts "Error: $name is not set"
    exit 1
  }
}

foreach lib $::env(LGN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(LGN_NETLIST)
link_design $::env(LGN_DESIGN)
read_sdc $::env(LGN_SDC)

proc append_line { text } {
  set report [open $::env(LGN_REPORT) a]
  puts $report $text
  close $report
}

# SUMMARY
set delay $::env(LGN_DELAY)
set report [open $::env(LGN_REPORT) w]
puts $report "== $::env(LGN_DESIGN) corner $::env(LGN_CORNER) $delay"
close $report
report_worst_slack -$delay -digits 1 >> $::env(LGN_REPORT)
report_tns -$delay -digits 1 >> $::env(LGN_REPORT)
append_line "== endpoints"
report_checks -path_delay $delay -group_path_count 20000 -endpoint_path_count 1 \
  -format summary -no_line_splits >> $::env(LGN_REPORT)
append_line "== end"

# WORST PATHS IN FULL
report_checks -path_delay $delay -group_path_count 10 -fields {fanout} -digits 1 \
  -no_line_splits > $::env(LGN_PATHS)

# The slice is timed once, and the top level sees it through this model.
if { [info exists ::env(LGN_MODEL)] && $::env(LGN_MODEL) != "" } {
  write_timing_model -library_name $::env(LGN_DESIGN)_$::env(LGN_CORNER) \
    -cell_name $::env(LGN_DESIGN) $::env(LGN_MODEL)
}
exit
