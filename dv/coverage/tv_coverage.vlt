`verilator_config
// Lines and branches of the RTL only. Cover properties of the bound checkers stay.
coverage_off -file "*dv/*"
