# Cluster delay line: readout rows one cycle after the final labels, one event pulse per event
# with its tag, and the two property banks taken in turn. Eta 4, labels, tags and delay-line rows
# free. Unbounded proof by k-induction of depth 5.
[options]
mode prove
depth 5
timeout 240

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS cct_pkg.sv cct_formal_pkg.sv cct_ram_1r1w.sv cct_split_delay.sv cct_row_source.sv cct_order_ref.sv cct_row_order.sv cct_split_delay_formal.sv --top cct_split_delay_formal
prep -top cct_split_delay_formal

[files]
../../rtl/cct_pkg.sv
../../rtl/cct_ram_1r1w.sv
../../rtl/cct_split_delay.sv
cct_formal_pkg.sv
cct_row_source.sv
cct_order_ref.sv
cct_row_order.sv
cct_split_delay_formal.sv
