# Slack of the paths between the free clock and the gated engine clock, in the
# flat synthesized netlist at one corner

set corner $::env(TV_CORNER)
set report $::env(TV_REPORT)

suppress_msg 1212
foreach lib $::env(TV_LIBS) {
  read_liberty $lib
}
read_verilog $::env(TV_NETLIST)
link_design tv_top
read_sdc $::env(TV_SDC)

# Same reset exception as syn/timing.tcl, since the reset is not buffered yet
set_false_path -from [get_ports rst_n]

# Flops and macros behind the clock gate
# Before clock tree synthesis the gate output drives their clock pins
# directly, so the cells on its net are the gated ones.
set gate [get_cells -hierarchical *u_eng_gate*]
if {[llength $gate] != 1} {
  error "expected one clock gate cell, found [llength $gate]"
}
set gclk [get_nets -of_objects [get_pins -of_objects $gate -filter "direction == output"]]
set registers [dict create]
foreach cell [concat [all_registers -cells] [get_cells -hierarchical -filter "ref_name =~ fake*"]] {
  dict set registers [get_full_name $cell] $cell
}
set gated {}
foreach pin [get_pins -of_objects $gclk] {
  set name [get_full_name [get_cells -of_objects $pin]]
  if {[dict exists $registers $name]} {
    lappend gated [dict get $registers $name]
    dict unset registers $name
  }
}
set free [dict values $registers]

proc worst {kind from to} {
  set paths [find_timing_paths -path_delay $kind -from $from -to $to -group_path_count 1]
  if {[llength $paths] == 0} {
    error "no $kind path between the free and the gated clock"
  }
  return [sta::format_time [[lindex $paths 0] slack] 1]
}

set out [open $report w]
puts $out "corner $corner"
puts $out "gated_cells [llength $gated]"
puts $out "free_to_gated_setup [worst max $free $gated]"
puts $out "free_to_gated_hold [worst min $free $gated]"
puts $out "gated_to_free_setup [worst max $gated $free]"
puts $out "gated_to_free_hold [worst min $gated $free]"
close $out

report_checks -path_delay min -from $free -to $gated -digits 1 > [file rootname $report]_paths.rpt
report_checks -path_delay min -from $gated -to $free -digits 1 >> [file rootname $report]_paths.rpt
