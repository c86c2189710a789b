# Post-synthesis timing of one corner (wc slow, bc fast)

set netlist $::env(TV_NETLIST)
set sdc $::env(TV_SDC)
set corner $::env(TV_CORNER)
set report_dir $::env(TV_REPORT_DIR)
set paths_per_unit 3
set endpoint_limit 50000

file mkdir $report_dir

# Libraries and design
# Each corner gets its own run. The slow and fast SIMPLE libraries of the PDK
# differ in some arcs (XOR2, XNOR2, HAxp5), which a two-corner session would
# leave unmatched at the fast corner.
suppress_msg 1212
define_corners $corner
foreach lib $::env(TV_LIBS) {
  read_liberty -corner $corner $lib
}
read_verilog $netlist
# TV_TOP names the module of a unit netlist; the block is tv_top
if {[info exists ::env(TV_TOP)]} {
  link_design $::env(TV_TOP)
} else {
  link_design tv_top
}
read_sdc $sdc

# The reset net has no buffer tree until placement, so its fanout of over ten
# thousand flops gives meaningless slews here. Reset timing is signed off
# after clock tree synthesis instead.
set_false_path -from [get_ports rst_n]

# Path helpers
proc unit_of {pin} {
  if {[get_property $pin is_port]} {
    return "(port)"
  }
  set name [get_full_name [get_cells -of_objects $pin]]
  if {![regexp {^([^./]+)[./]} $name match unit]} {
    return "(top)"
  }
  return $unit
}

# Bit indices and mapping suffixes are dropped so that a bus counts once
proc family_of {pin} {
  if {[get_property $pin is_port]} {
    set name [get_full_name $pin]
  } else {
    set name [get_full_name [get_cells -of_objects $pin]]
  }
  regsub -all {\[[0-9]+\]} $name {} name
  regsub {\$.*$} $name {} name
  regsub -all {_[0-9]+_$} $name {} name
  return $name
}

# Logic depth counts the cells after the launching register or port. Buffers
# are counted apart because the mapper builds high-fanout nets as buffer
# chains, which placement will replace with trees.
proc path_shape {path_end} {
  set depth 0
  set buffers 0
  set first 1
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] != "output" || [get_property $pin is_port]} {
      set first 0
      continue
    }
    if {!$first} {
      set cell [get_property [get_cells -of_objects $pin] ref_name]
      if {[string match BUF* $cell]} {
        incr buffers
      } else {
        incr depth
      }
    }
    set first 0
  }
  return [list $depth $buffers]
}

proc slack_text {value} {
  return [format %.0f $value]
}

# Per-unit worst paths
proc report_units {corner delay file_name} {
  global paths_per_unit endpoint_limit
  set path_ends [find_timing_paths -path_delay $delay -corner $corner \
    -group_path_count $endpoint_limit -endpoint_path_count 1 -sort_by_slack]
  set units {}
  foreach path_end $path_ends {
    set end_pin [get_property $path_end endpoint]
    set unit [unit_of $end_pin]
    set family "[family_of [get_property $path_end startpoint]] -> [family_of $end_pin]"
    if {![dict exists $units $unit]} {
      dict set units $unit {}
    }
    set seen [dict get $units $unit]
    if {[llength $seen] >= $paths_per_unit || [lsearch -exact -index 0 $seen $family] >= 0} {
      continue
    }
    lassign [path_shape $path_end] depth buffers
    set start_pin [get_property $path_end startpoint]
    dict lappend units $unit [list $family [get_property $path_end slack] $depth $buffers \
      [get_full_name $start_pin] [get_full_name $end_pin]]
  }
  set channel [open $file_name w]
  puts $channel [format "%-10s %8s %6s %7s  %s" unit slack depth buffers "startpoint -> endpoint"]
  foreach unit [dict keys $units] {
    foreach entry [dict get $units $unit] {
      lassign $entry family slack depth buffers start end
      puts $channel [format "%-10s %8s %6d %7d  %s -> %s" $unit [slack_text $slack] $depth $buffers \
        $start $end]
    }
  }
  close $channel
}

# Worst slack and failing endpoints
proc corner_summary {corner delay file_name} {
  set path_ends [find_timing_paths -path_delay $delay -corner $corner \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0 -sort_by_slack]
  set total 0.0
  set channel [open $file_name w]
  foreach path_end $path_ends {
    set slack [get_property $path_end slack]
    set total [expr {$total + $slack}]
    puts $channel [format "%8s  %s -> %s" [slack_text $slack] \
      [get_full_name [get_property $path_end startpoint]] [get_full_name [get_property $path_end endpoint]]]
  }
  close $channel
  set worst [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack]
  set worst_slack [get_property [lindex $worst 0] slack]
  return [list $worst_slack [llength $path_ends] $total]
}

# Summary
set summary [open $report_dir/summary_$corner.txt w]
set leaf_cells [get_cells -hierarchical -filter "is_hierarchical == 0" *]
set macros [get_cells -hierarchical -quiet -filter "ref_name =~ fake*" *]
puts $summary "netlist   $netlist"
puts $summary "cells     [llength $leaf_cells] ([llength $macros] memory macros)"
puts $summary "clock     [format %.0f [get_property [get_clocks clk] period]] ps"
puts $summary ""
puts $summary [format "%-6s %-6s %10s %10s %12s" corner check worst failing total]
foreach {check delay} {setup max hold min} {
  lassign [corner_summary $corner $delay $report_dir/failing_${check}_$corner.txt] worst failing total
  set worst_slack($check) $worst
  puts $summary [format "%-6s %-6s %10s %10d %12s" $corner $check [slack_text $worst] $failing \
    [slack_text $total]]
}
close $summary

# Detailed reports
foreach {check delay} {setup max hold min} {
  report_units $corner $delay $report_dir/units_${check}_$corner.txt
  report_checks -path_delay $delay -corner $corner -group_path_count 20 -endpoint_path_count 1 \
    -fields {fanout cap slew} -digits 0 > $report_dir/paths_${check}_$corner.txt
}

# Engine clock gate enable
set gates [get_cells -hierarchical -quiet -filter "ref_name =~ ICG*" *]
if {[llength $gates] > 0} {
  report_checks -path_delay min_max -corner $corner \
    -to [get_pins -of_objects $gates -filter "direction == input"] \
    -fields {fanout cap slew} -digits 0 > $report_dir/paths_clock_gate_$corner.txt
}

# Setup must close here. Hold is left to the repair after clock tree synthesis.
if {$worst_slack(setup) < 0} {
  puts "setup fails at $corner: worst slack [slack_text $worst_slack(setup)] ps"
  exit 1
}
