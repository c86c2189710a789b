# Final timing and routing state of one laid-out run at one corner

set results $::env(TV_RESULTS)
set corner $::env(TV_CORNER)
set report $::env(TV_REPORT)

source [file join [file dirname [info script]] load_run.tcl]

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Summary lines, read by check_run.py
set out [open $report w]
puts $out "corner $corner"
puts $out "setup_ws [sta::format_time [sta::worst_slack_cmd max] 1]"
puts $out "setup_tns [sta::format_time [sta::total_negative_slack_cmd max] 1]"
puts $out "setup_violations [sta::endpoint_violation_count max]"
puts $out "hold_ws [sta::format_time [sta::worst_slack_cmd min] 1]"
puts $out "hold_tns [sta::format_time [sta::total_negative_slack_cmd min] 1]"
puts $out "hold_violations [sta::endpoint_violation_count min]"
puts $out "unrouted_nets $unrouted"
close $out

# Worst paths for the record
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1 \
  > [file rootname $report]_setup.rpt
report_checks -path_delay min -group_path_count 5 -fields {fanout cap slew} -digits 1 \
  > [file rootname $report]_hold.rpt
