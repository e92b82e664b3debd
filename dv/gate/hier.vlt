`verilator_config

// Kept units of the small build
hier_block -module "cct_*$cct_top_small.*"
