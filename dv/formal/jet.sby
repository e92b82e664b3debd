# Jet finder: one list per event, 102 cycles after its first replay row, with its tag. Eta 4,
# towers, tags and density free. Unbounded proof by k-induction of depth 20.
[options]
mode prove
depth 20
timeout 240

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS cct_pkg.sv cct_formal_pkg.sv cct_ram_1r1w.sv cct_jet_window.sv cct_jet_peak.sv cct_jet_select.sv cct_jet.sv cct_row_source.sv cct_order_ref.sv cct_row_order.sv cct_jet_formal.sv --top cct_jet_formal
prep -top cct_jet_formal

[files]
../../rtl/cct_pkg.sv
../../rtl/cct_ram_1r1w.sv
../../rtl/cct_jet_window.sv
../../rtl/cct_jet_peak.sv
../../rtl/cct_jet_select.sv
../../rtl/cct_jet.sv
cct_formal_pkg.sv
cct_row_source.sv
cct_order_ref.sv
cct_row_order.sv
cct_jet_formal.sv
