-f rtl/common.f
rtl/cct_top_large.sv
