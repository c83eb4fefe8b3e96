[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top iv_port_arb_wq_formal iv_pkg.sv iv_tmr_reg.sv iv_port_arb.sv iv_write_queue.sv iv_port_arb_wq_formal.sv
prep -top iv_port_arb_wq_formal

[files]
rtl/iv_pkg.sv
rtl/iv_tmr_reg.sv
rtl/iv_port_arb.sv
rtl/iv_write_queue.sv
tests/formal/port_arb/iv_port_arb_wq_formal.sv
