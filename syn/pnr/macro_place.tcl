# Memory macros in column pairs around shared pin channels
# Every signal pin of a fakeram sits on its left edge on M4. The left column
# of each pair is flipped (MY) so that both columns face one channel of
# TV_MACRO_CHANNEL um, where their logic is placed, and the backs of two pairs
# sit two halos apart. Routing crosses the macros on M5 and above.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set channel $::env(TV_MACRO_CHANNEL)

# Macros in name order, so that the banks of one memory stay together
set names {}
set width 0.0
set height 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  lappend names [$inst getName]
  set width [expr {max($width, double([$master getWidth]) / $dbu)}]
  set height [expr {max($height, double([$master getHeight]) / $dbu)}]
}
set names [lsort -dictionary $names]
set count [llength $names]

# Columns and rows
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_w [expr {double([$core dx]) / $dbu}]
set core_h [expr {double([$core dy]) / $dbu}]
set row_pitch [expr {$height + 2 * $halo_y}]
if {[info exists ::env(TV_MACRO_ROWS)] && $::env(TV_MACRO_ROWS) ne ""} {
  set rows $::env(TV_MACRO_ROWS)
} else {
  set rows [expr {int(($core_h + 2 * $halo_y) / $row_pitch)}]
}
set columns [expr {($count + $rows - 1) / $rows}]
set pair_w [expr {2 * $width + $channel}]
set pair_pitch [expr {$pair_w + 2 * $halo_x}]

# A lone last column still gets a channel on its pin side
set pairs [expr {$columns / 2}]
set block_w [expr {$pairs * $pair_pitch - 2 * $halo_x}]
if {$columns % 2} {
  set block_w [expr {$block_w + ($pairs > 0 ? 2 * $halo_x : 0) + $width + $channel}]
}
set block_h [expr {$rows * $row_pitch - 2 * $halo_y}]
if {$block_w > $core_w || $block_h > $core_h} {
  utl::error FLW 900 [format "%d macros in %d x %d need %.1f x %.1f um, core is %.1f x %.1f um" \
    $count $columns $rows $block_w $block_h $core_w $core_h]
}

# Centred in the core, leaving the spare core for logic and pins
set x0 [expr {$core_lx + ($core_w - $block_w) / 2}]
set y0 [expr {$core_ly + ($core_h - $block_h) / 2}]
puts [format "Macro columns: %d macros, %d columns of %d, channel %.1f um, block %.1f x %.1f um" \
  $count $columns $rows $channel $block_w $block_h]

for {set index 0} {$index < $count} {incr index} {
  set column [expr {$index / $rows}]
  set row [expr {$index % $rows}]
  set pair_x [expr {$x0 + ($column / 2) * $pair_pitch}]
  if {$column % 2 == 0} {
    set x $pair_x
    set orient MY
  } else {
    set x [expr {$pair_x + $width + $channel}]
    set orient R0
  }
  set y [expr {$y0 + $row * $row_pitch}]
  place_macro -macro_name [lindex $names $index] -location [list $x $y] -orientation $orient
}

foreach name $names {
  set box [[$block findInst $name] getBBox]
  puts [format "  %s %s %.3f %.3f %.3f %.3f" $name [[$block findInst $name] getOrient] \
    [expr {double([$box xMin]) / $dbu}] [expr {double([$box yMin]) / $dbu}] \
    [expr {double([$box xMax]) / $dbu}] [expr {double([$box yMax]) / $dbu}]]
}
