# Paths between the free and the gated clock tree of the tv_loop_gated layout
# run, at one corner, with the extracted parasitics

set results $::env(TV_RESULTS)
set corner $::env(TV_CORNER)
set report $::env(TV_REPORT)

source [file join [file dirname [info script]] load_run.tcl]

# Flops of tv_loop are gated, the harness's own flops are free
set gated {}
set free {}
foreach cell [all_registers -cells] {
  if {[string match "u_loop*" [get_full_name $cell]]} {
    lappend gated $cell
  } else {
    lappend free $cell
  }
}
if {[llength $gated] == 0 || [llength $free] == 0} {
  error "expected gated and free flops, found [llength $gated] and [llength $free]"
}

proc worst {kind from to} {
  set paths [find_timing_paths -path_delay $kind -from $from -to $to -group_path_count 1]
  if {[llength $paths] == 0} {
    error "no $kind path between the two trees"
  }
  return [sta::format_time [[lindex $paths 0] slack] 1]
}

set out [open $report w]
puts $out "corner $corner"
puts $out "gated_flops [llength $gated]"
puts $out "free_flops [llength $free]"
puts $out "free_to_gated_setup [worst max $free $gated]"
puts $out "free_to_gated_hold [worst min $free $gated]"
puts $out "gated_to_free_setup [worst max $gated $free]"
puts $out "gated_to_free_hold [worst min $gated $free]"
close $out

report_checks -path_delay min -from $free -to $gated -format full_clock_expanded -digits 1 \
  > [file rootname $report]_paths.rpt
report_checks -path_delay min -from $gated -to $free -format full_clock_expanded -digits 1 \
  >> [file rootname $report]_paths.rpt
