[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top iv_write_queue_formal iv_pkg.sv iv_tmr_reg.sv iv_write_queue.sv iv_write_queue_formal.sv
prep -top iv_write_queue_formal

[files]
rtl/iv_pkg.sv
rtl/iv_tmr_reg.sv
rtl/iv_write_queue.sv
tests/formal/write_queue/iv_write_queue_formal.sv
