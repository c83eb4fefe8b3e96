[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top iv_gs_window_hold_formal iv_pkg.sv iv_tmr_reg.sv iv_secded_enc.sv iv_secded_dec.sv iv_gs_fifo.sv iv_gs_unit.sv iv_gs_window_hold_formal.sv
prep -top iv_gs_window_hold_formal
# A select past the end of a queue's slots reads x: each becomes a free
# value (memories mapped first, so a counterexample trace maps back).
memory_map
opt -fast
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
rtl/iv_pkg.sv
rtl/iv_tmr_reg.sv
rtl/iv_secded_enc.sv
rtl/iv_secded_dec.sv
rtl/iv_gs_fifo.sv
rtl/iv_gs_unit.sv
tests/formal/port_arb/iv_gs_window_hold_formal.sv
