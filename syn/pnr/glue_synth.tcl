# Synthesis of the glue of a split unit, for a layout run of its own.
#
# The flow's synthesis runs first, with the unit's children as black boxes
# (SYNTH_BLACKBOXES). Then every black-box instance is removed, and each of
# its pins becomes a port of the unit named <instance>_<pin>, an input where
# the child drove the glue and an output where the glue drove the child. The
# glue is left with the unit's own ports and its children's, as the children
# see them, except their clocks, and every port gets the 30% budget of the
# synthesis SDC.

source $::env(SCRIPTS_DIR)/synth.tcl

set top $::env(DESIGN_NAME)
set children [list]
foreach m $::env(SYNTH_BLACKBOXES) {
  select -assert-min 1 $top/t:$m
  lappend children $top/t:$m
}
expose -evert -sep _ {*}$children
select -assert-none $top/t:tv_*

# A child's clock comes from the clock tree, not through the glue, so its
# clock pin gets no port
delete $top/o:*_clk

# The glue alone, before the port buffers below
tee -o $::env(REPORTS_DIR)/glue_stat.txt stat {*}$lib_args

# With TV_GLUE_THROUGH=drop, a connection that the glue would only buffer
# from one port to another (from one child to another, or between a child and
# a port of the unit) is left out of the run with its output port. It is a
# wire of the unit with no logic, and the runs on either side of it time
# their own ports. An input port that then drives nothing is left out too.
set tv_drop [expr {[info exists ::env(TV_GLUE_THROUGH)] && $::env(TV_GLUE_THROUGH) eq "drop"}]
if {$tv_drop} {
  # One buffer per connection, not one per wire on its way
  opt_clean -purge
}

# Ports that now meet another port or a constant directly
hilomap -singleton -hicell {*}$::env(TIEHI_CELL_AND_PORT) -locell {*}$::env(TIELO_CELL_AND_PORT)
insbuf -buf {*}$::env(MIN_BUF_CELL_AND_PORTS)
opt_clean -purge

if {$tv_drop} {
  lassign $::env(MIN_BUF_CELL_AND_PORTS) buf_cell buf_in buf_out
  select -set tv_bufs $top/t:$buf_cell
  select -set tv_through $top/i:* %co:+\[$buf_in\] @tv_bufs %i \
    $top/o:* %ci:+\[$buf_out\] @tv_bufs %i %i
  select -set tv_through_out @tv_through %co:+\[$buf_out\] $top/o:* %i
  tee -o $::env(REPORTS_DIR)/glue_through.txt select -count @tv_through
  delete @tv_through
  delete -port @tv_through_out
  opt_clean -purge
  select -set tv_idle $top/i:* $top/t:* %ci $top/i:* %i %d
  tee -a $::env(REPORTS_DIR)/glue_through.txt select -count @tv_idle
  delete -port @tv_idle
  opt_clean -purge
}

tee -o $::env(REPORTS_DIR)/synth_check.txt check
tee -o $::env(REPORTS_DIR)/synth_stat.txt stat {*}$lib_args
check -assert -mapped
write_verilog -nohex -nodec $::env(RESULTS_DIR)/1_2_yosys.v
