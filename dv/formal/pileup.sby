# Pile-up: the 88-row replay of every event once, from 77 cycles after its first row, with its
# tag. Eta 4, towers, tags and lane failures free. Unbounded proof by k-induction of depth 5.
[options]
mode prove
depth 5
timeout 240

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS cct_pkg.sv cct_formal_pkg.sv cct_ram_1r1w.sv cct_pileup.sv cct_row_source.sv cct_order_ref.sv cct_row_order.sv cct_pileup_formal.sv --top cct_pileup_formal
prep -top cct_pileup_formal

[files]
../../rtl/cct_pkg.sv
../../rtl/cct_ram_1r1w.sv
../../rtl/cct_pileup.sv
cct_formal_pkg.sv
cct_row_source.sv
cct_order_ref.sv
cct_row_order.sv
cct_pileup_formal.sv
