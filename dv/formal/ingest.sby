# Ingest event timer: T0 pulses at least one slot apart and numbered from zero after reset, and
# the aligned rows of every T0 once, from T0+17, with its tag. One lane, lane traffic, enables,
# resync and settings free. Unbounded proof by k-induction of depth 5.
[options]
mode prove
depth 5
timeout 240

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS cct_pkg.sv cct_formal_pkg.sv cct_ingest_lane.sv cct_ingest.sv cct_order_ref.sv cct_ingest_formal.sv --top cct_ingest_formal
prep -top cct_ingest_formal

[files]
../../rtl/cct_pkg.sv
../../rtl/cct_ingest_lane.sv
../../rtl/cct_ingest.sv
cct_formal_pkg.sv
cct_order_ref.sv
cct_ingest_formal.sv
