[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top iv_cmd_fifo_formal iv_pkg.sv iv_tmr_reg.sv iv_secded_enc.sv iv_secded_dec.sv iv_cmd_fifo.sv iv_cmd_fifo_formal.sv
prep -top iv_cmd_fifo_formal

[files]
rtl/iv_pkg.sv
rtl/iv_tmr_reg.sv
rtl/iv_secded_enc.sv
rtl/iv_secded_dec.sv
rtl/iv_cmd_fifo.sv
tests/formal/cmd_fifo/iv_cmd_fifo_formal.sv
