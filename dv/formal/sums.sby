# Energy sums: one result per event in order, three cycles after its jets with their tag, HT
# joined with the missing ET of its own event number. Eta 4, towers and jets free, jets at the
# block's schedule. Unbounded proof by k-induction of depth 26.
[options]
mode prove
depth 26
timeout 240

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS cct_pkg.sv cct_formal_pkg.sv cct_sums_trig.sv cct_sums_cordic.sv cct_sums.sv cct_row_source.sv cct_order_ref.sv cct_row_order.sv cct_sums_formal.sv --top cct_sums_formal
prep -top cct_sums_formal

[files]
../../rtl/cct_pkg.sv
../../rtl/cct_sums_trig.sv
../../rtl/cct_sums_cordic.sv
../../rtl/cct_sums.sv
cct_formal_pkg.sv
cct_row_source.sv
cct_order_ref.sv
cct_row_order.sv
cct_sums_formal.sv
