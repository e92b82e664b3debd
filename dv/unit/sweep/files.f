+incdir+dv/unit
rtl/cct_pkg.sv
rtl/cct_ram_1r1w.sv
rtl/cct_seed.sv
rtl/cct_sweep.sv
dv/unit/sweep/tb_sweep_chain.sv
dv/unit/sweep/tb_sweep_pass.sv
dv/unit/sweep/tb_sweep.sv
