# Elaboration check of the whole design.
# Fails on any latch outside the clock-gate wrapper, any combinational loop,
# and any undriven or multiply driven net.
set top [expr {[info exists ::env(TV_ELAB_TOP)] ? $::env(TV_ELAB_TOP) : "tv_top"}]
set flist [expr {[info exists ::env(TV_ELAB_FILELIST)] ? $::env(TV_ELAB_FILELIST) : "rtl/tv_top.f"}]

yosys read_slang -I rtl/include -f $flist --top $top
yosys hierarchy -check -top $top
yosys proc

# The clock gate's enable latch is the only intended latch
yosys select -assert-none {*/t:$dlatch} {*/t:$adlatch} %u {*/t:$dlatchsr} %u {*/a:src=*tv_clock_gate.v*} %d

yosys flatten
yosys opt_clean
yosys check -assert -noinit
yosys log "elab: clean"
