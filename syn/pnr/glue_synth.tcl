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

# Ports that now meet another port or a constant directly
hilomap -singleton -hicell {*}$::env(TIEHI_CELL_AND_PORT) -locell {*}$::env(TIELO_CELL_AND_PORT)
insbuf -buf {*}$::env(MIN_BUF_CELL_AND_PORTS)
opt_clean -purge

tee -o $::env(REPORTS_DIR)/synth_check.txt check
tee -o $::env(REPORTS_DIR)/synth_stat.txt stat {*}$lib_args
check -assert -mapped
write_verilog -nohex -nodec $::env(RESULTS_DIR)/1_2_yosys.v
