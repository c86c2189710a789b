`verilator_config
// Step queue level and drop-stage records, read by the testbench for its corner counts
public_flat_rd -module "tv_wdec" -var "queue_level"
public_flat_rd -module "tv_wdec_drop" -var "rec_count"
public_flat_rd -module "tv_wdec_drop" -var "rec_head"
public_flat_rd -module "tv_wdec_drop" -var "rec_late"
public_flat_rd -module "tv_wdec_drop" -var "owed_index"
public_flat_rd -module "tv_wdec_drop" -var "mask_to_record"
