+incdir+dv/unit
rtl/cct_pkg.sv
rtl/cct_ram_1r1w.sv
rtl/cct_sort_out_bitonic.sv
rtl/cct_sort_out_fifo.sv
rtl/cct_sort_out.sv
dv/unit/sort_out/tb_sort_out.sv
