+incdir+dv/unit
rtl/cct_pkg.sv
rtl/cct_sums_trig.sv
rtl/cct_sums_cordic.sv
rtl/cct_sums.sv
dv/unit/sums/tb_sums_run.sv
dv/unit/sums/tb_sums.sv
