`verilator_config

// Kept units of the small build, under their plain names
hier_block -module "cct_*_cct_top_small_*"
