# Routed design of one layout run ($results) with its extracted parasitics
# Each corner gets its own session for the same reason as in synthesis: the
# slow and fast libraries differ in some arcs (XOR2, XNOR2, HAxp5).
suppress_message STA 1212
foreach lib $::env(TV_LIBS) {
  read_liberty $lib
}
read_db $results/6_final.odb

# TV_SDC, when set, times a finished run against another SDC than the one it
# was laid out with
if {[info exists ::env(TV_SDC)] && $::env(TV_SDC) ne ""} {
  read_sdc $::env(TV_SDC)
} else {
  read_sdc $results/6_final.sdc
}
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]
