# Queue engine of the small build (eta 16, 256-entry FIFO): the budget, issue and write
# deadlines and the empty engine outside its window, as in queue_engine.sby.
# Unbounded proof by k-induction of depth 12.
[options]
mode prove
depth 12
timeout 240

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -G NumEta=16 -G Depth=256 cct_pkg.sv cct_formal_pkg.sv cct_queue_fifo.sv cct_queue_stage.sv cct_queue_engine.sv cct_queue_engine_formal.sv --top cct_queue_engine_formal
prep -top cct_queue_engine_formal

[files]
../../rtl/cct_pkg.sv
../../rtl/cct_queue_fifo.sv
../../rtl/cct_queue_stage.sv
../../rtl/cct_queue_engine.sv
cct_formal_pkg.sv
cct_queue_engine_formal.sv
