# Queue engine: at most 80 pops per event, no issue after window cycle D - 6, no frame write after
# D - 4, window closed at D - 1 and the engine empty outside its window, so empty when its next
# event opens. Candidate rows and frame words are free, at eta 4 and a 32-entry FIFO.
# Unbounded proof by k-induction of depth 12.
[options]
mode prove
depth 12
timeout 240

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS cct_pkg.sv cct_formal_pkg.sv cct_queue_fifo.sv cct_queue_stage.sv cct_queue_engine.sv cct_queue_engine_formal.sv --top cct_queue_engine_formal
prep -top cct_queue_engine_formal

[files]
../../rtl/cct_pkg.sv
../../rtl/cct_queue_fifo.sv
../../rtl/cct_queue_stage.sv
../../rtl/cct_queue_engine.sv
cct_formal_pkg.sv
cct_queue_engine_formal.sv
