+incdir+dv/unit
rtl/cct_pkg.sv
rtl/cct_ram_1r1w.sv
rtl/cct_jet_window.sv
rtl/cct_jet_peak.sv
rtl/cct_jet_select.sv
rtl/cct_jet.sv
dv/unit/jet/jet_bench.sv
dv/unit/jet/tb_jet.sv
