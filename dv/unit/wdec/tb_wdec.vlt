`verilator_config
// Step queue level, read by the testbench for its largest value
public_flat_rd -module "tv_wdec" -var "queue_level"
