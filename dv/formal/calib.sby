# Calibration: every row three cycles after it entered, with its event's tag. Eta 4, towers,
# tags and table writes free. Unbounded proof by k-induction of depth 5.
[options]
mode prove
depth 5
timeout 240

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS cct_pkg.sv cct_formal_pkg.sv cct_calib.sv cct_row_source.sv cct_order_ref.sv cct_row_order.sv cct_calib_formal.sv --top cct_calib_formal
prep -top cct_calib_formal

[files]
../../rtl/cct_pkg.sv
../../rtl/cct_calib.sv
cct_formal_pkg.sv
cct_row_source.sv
cct_order_ref.sv
cct_row_order.sv
cct_calib_formal.sv
