+incdir+dv/unit
rtl/cct_pkg.sv
rtl/cct_ram_1r1w.sv
rtl/cct_csr_spy_regs.sv
rtl/cct_csr_spy_capture.sv
rtl/cct_csr_spy_readout.sv
rtl/cct_csr_spy.sv
rtl/cct_calib.sv
rtl/cct_pileup.sv
dv/unit/front/tb_front_bench.sv
dv/unit/front/tb_front_spy.sv
dv/unit/front/tb_front.sv
