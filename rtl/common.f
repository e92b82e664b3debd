rtl/cct_pkg.sv
rtl/cct_ram_1r1w.sv
rtl/cct_ram_1p.sv
rtl/cct_rst_sync.sv
rtl/cct_csr.sv
rtl/cct_ingest.sv
rtl/cct_calib.sv
rtl/cct_pileup.sv
rtl/cct_seed.sv
rtl/cct_sweep.sv
rtl/cct_queue.sv
rtl/cct_split.sv
rtl/cct_props.sv
rtl/cct_cluster.sv
rtl/cct_sort_out.sv
rtl/cct_top.sv
