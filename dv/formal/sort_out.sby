# Sort and output unit: every frame released at T0 + L - 1 in T0 order with its event number,
# pushed whole when 40 beats are free and dropped whole otherwise, header on the stream at T0 + L
# with the output FIFO empty, and a beat on the stream in every cycle in which the FIFO holds one.
# Cluster beats are cut away. Small build, L = 630.
# Unbounded proof by k-induction of depth 4.
[options]
mode prove
depth 4
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS cct_pkg.sv cct_ram_1r1w.sv cct_sort_out_bitonic.sv cct_sort_out_fifo.sv cct_sort_out.sv cct_sort_out_formal.sv --top cct_sort_out_formal
hierarchy -top cct_sort_out_formal
cutpoint w:*u_frame_ram.rd_data_o
prep -top cct_sort_out_formal

[files]
../../rtl/cct_pkg.sv
../../rtl/cct_ram_1r1w.sv
../../rtl/cct_sort_out_bitonic.sv
../../rtl/cct_sort_out_fifo.sv
../../rtl/cct_sort_out.sv
cct_sort_out_formal.sv
