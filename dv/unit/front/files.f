rtl/cct_pkg.sv
rtl/cct_ram_1r1w.sv
rtl/cct_csr.sv
rtl/cct_calib.sv
rtl/cct_pileup.sv
dv/unit/front/tb_front_bench.sv
dv/unit/front/tb_front.sv
