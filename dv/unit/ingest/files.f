+incdir+dv/unit
rtl/cct_pkg.sv
rtl/cct_ingest_lane.sv
rtl/cct_ingest.sv
dv/unit/ingest/tb_ingest_bench.sv
dv/unit/ingest/tb_ingest_lane.sv
dv/unit/ingest/tb_ingest.sv
