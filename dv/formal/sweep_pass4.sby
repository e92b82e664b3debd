# Sweep pass 4: the 72 rows of every event once, the first 3 cycles after the first input row,
# with its tag. Eta 4, labels, seam rows and tags free. Unbounded proof by k-induction of depth 5.
[options]
mode prove
depth 5
timeout 240

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -G Pass=3 -G Offset=3 cct_pkg.sv cct_formal_pkg.sv cct_ram_1r1w.sv cct_sweep.sv cct_row_source.sv cct_order_ref.sv cct_row_order.sv cct_sweep_formal.sv --top cct_sweep_formal
prep -top cct_sweep_formal

[files]
../../rtl/cct_pkg.sv
../../rtl/cct_ram_1r1w.sv
../../rtl/cct_sweep.sv
cct_formal_pkg.sv
cct_row_source.sv
cct_order_ref.sv
cct_row_order.sv
cct_sweep_formal.sv
