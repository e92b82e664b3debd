[gold]
read_slang -D SYNTHESIS --keep-hierarchy -G Cfg=cct_pkg::CfgSmall @GOLD@/rtl/cct_pkg.sv @GOLD@/rtl/cct_queue_fifo.sv @GOLD@/rtl/cct_queue_stage.sv @GOLD@/rtl/cct_queue_engine.sv --top cct_queue_engine
hierarchy -top cct_queue_engine
blackbox cct_queue_fifo* cct_queue_stage*
prep -top cct_queue_engine
memory_map

[gate]
read_slang -D SYNTHESIS --keep-hierarchy -G Cfg=cct_pkg::CfgSmall @GATE@/rtl/cct_pkg.sv @GATE@/rtl/cct_queue_fifo.sv @GATE@/rtl/cct_queue_stage.sv @GATE@/rtl/cct_queue_engine.sv --top cct_queue_engine
hierarchy -top cct_queue_engine
blackbox cct_queue_fifo* cct_queue_stage*
prep -top cct_queue_engine
memory_map

[match cct_queue_engine]
gold-nomatch fifo_drop
gate-nomatch fifo_drop

[strategy sat]
use sat
depth 2
