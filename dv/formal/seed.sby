# Seed finder: the label and delay-line rows of every event once, from 11 cycles after its first
# replay row, with its tag. Eta 4, towers and tags free. Unbounded proof by k-induction of depth 5.
[options]
mode prove
depth 5
timeout 240

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS cct_pkg.sv cct_formal_pkg.sv cct_seed.sv cct_row_source.sv cct_order_ref.sv cct_row_order.sv cct_seed_formal.sv --top cct_seed_formal
prep -top cct_seed_formal

[files]
../../rtl/cct_pkg.sv
../../rtl/cct_seed.sv
cct_formal_pkg.sv
cct_row_source.sv
cct_order_ref.sv
cct_row_order.sv
cct_seed_formal.sv
