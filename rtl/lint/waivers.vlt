`verilator_config
// Behavioural clock gate: the enable latch and the gated clock are intended
lint_off -rule LATCH -file "*rtl/common/tv_clock_gate.v"
lint_off -rule COMBDLY -file "*rtl/common/tv_clock_gate.v"
