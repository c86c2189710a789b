`verilator_config
// Behavioural clock gate: the enable latch and the gated clock are intended
lint_off -rule LATCH -file "*rtl/common/tv_clock_gate.v"
lint_off -rule COMBDLY -file "*rtl/common/tv_clock_gate.v"
// PDK macro and cell stubs have ports only, because the flow takes the real
// views from the PDK libraries
lint_off -rule UNUSEDSIGNAL -file "*rtl/asap7/lint/*.v"
lint_off -rule UNDRIVEN -file "*rtl/asap7/lint/*.v"
