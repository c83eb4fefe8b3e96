[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top iv_port_arb_formal iv_pkg.sv iv_port_arb.sv iv_zeroize.sv iv_fix_queue.sv iv_scrubber.sv iv_port_arb_formal.sv
prep -top iv_port_arb_formal

[files]
rtl/iv_pkg.sv
rtl/iv_port_arb.sv
rtl/iv_zeroize.sv
rtl/iv_fix_queue.sv
rtl/iv_scrubber.sv
tests/formal/port_arb/iv_port_arb_formal.sv
