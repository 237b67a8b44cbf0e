foreach name {LGN_LIBS LGN_NETLISTS LGN_DESIGN LGN_SDC LGN_DELAY LGN_REPORT LGN_PATHS LGN_PATH_COUNT} {
  if { ![info exists ::env($name)] || $::env($name) == "" } {
    puts "Error: $name is not set"
    exit 1
  }
}
set delay $::env(LGN_DELAY)
set report $::env(LGN_REPORT)

# DESIGN
# The top-level netlist instances the slice netlist by name, so a missing slice is an
# error here rather than a silent black box.
foreach lib $::env(LGN_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(LGN_NETLISTS) {
  read_verilog $netlist
}
link_design -no_black_boxes $::env(LGN_DESIGN)
read_sdc -echo $::env(LGN_SDC)

# SUMMARY
set file [open $report w]
puts $file "== $::env(LGN_DESIGN) $delay"
puts $file "slice instances [llength [get_cells -filter ref_name==lgn_slice *]]"

# A register that sees no clock drops out of every path, so its count is reported
check_setup -no_clock > $report.check
set check [open $report.check]
set text [read $check]
close $check
file delete $report.check
set unclocked 0
regexp {There (?:is|are) (\d+) unclocked} $text -> unclocked
puts $file "unclocked register pins $unclocked"

# CHECKS
# OpenSTA puts recovery and removal at the asynchronous reset and set pins into the path
# group asynchronous. They are reported apart from the setup or hold checks of every other
# group, so that the reset release has figures of its own.
set reset_check [expr {$delay == "max" ? "recovery" : "removal"}]
set data_groups {}
foreach group [sta::path_group_names] {
  if { $group ni {asynchronous unconstrained} } {
    lappend data_groups $group
  }
}

# Worst slack, total negative slack and failing endpoints of a set of path groups, in ps.
# An endpoint in more than one group counts once, with its worst slack.
proc lgn_figures { delay groups } {
  set worst ""
  foreach end [find_timing_paths -path_delay $delay -path_group $groups -group_path_count 1] {
    set slack [expr 1e12 * [$end slack]]
    if { $worst == "" || $slack < $worst } {
      set worst $slack
    }
  }
  set failing [dict create]
  foreach end [find_timing_paths -path_delay $delay -path_group $groups -slack_max 0 \
                 -group_path_count 100000000 -endpoint_path_count 1] {
    set pin [get_full_name [[$end path] pin]]
    set slack [expr 1e12 * [$end slack]]
    if { ![dict exists $failing $pin] || $slack < [dict get $failing $pin] } {
      dict set failing $pin $slack
    }
  }
  set tns 0.0
  foreach slack [dict values $failing] {
    set tns [expr $tns + $slack]
  }
  return [list $worst $tns [dict size $failing]]
}

lassign [lgn_figures $delay $data_groups] worst tns failing
puts $file [format "worst slack %s %.1f" $delay $worst]
puts $file [format "tns %s %.1f" $delay $tns]
puts $file "failing endpoints $failing"

# A run without a single reset check has lost the reset release, which the report fails.
lassign [lgn_figures $delay asynchronous] worst tns failing
if { $worst == "" } {
  puts $file "worst slack $reset_check none"
} else {
  puts $file [format "worst slack %s %.1f" $reset_check $worst]
}
puts $file [format "tns %s %.1f" $reset_check $tns]
puts $file "failing $reset_check $failing"

# PATH LISTS
foreach {title groups} [list "" $data_groups "reset " asynchronous] {
  puts $file "== ${title}worst"
  close $file
  report_checks -path_delay $delay -path_group $groups -group_path_count 10 \
    -endpoint_path_count 1 -format summary -no_line_splits >> $report

  set file [open $report a]
  puts $file "== ${title}failing"
  close $file
  report_checks -path_delay $delay -path_group $groups -slack_max 0 \
    -group_path_count 100000000 -endpoint_path_count 1 -format summary -no_line_splits \
    >> $report
  set file [open $report a]
}
puts $file "== end"
close $file

# WORST PATHS IN FULL
foreach {groups redirect} [list $data_groups > asynchronous >>] {
  report_checks -path_delay $delay -path_group $groups \
    -group_path_count $::env(LGN_PATH_COUNT) -endpoint_path_count 1 \
    -fields {fanout input_pin net} -digits 1 -no_line_splits $redirect $::env(LGN_PATHS)
}
exit
