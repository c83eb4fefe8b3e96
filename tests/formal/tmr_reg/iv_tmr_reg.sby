[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top iv_tmr_reg_formal iv_tmr_reg.sv iv_tmr_reg_formal.sv
connect -unset stored_a_q
connect -unset stored_b_q
connect -unset stored_c_q
connect -port $driver$dut.copy_a_q Q stored_a_q
connect -port $driver$dut.copy_b_q Q stored_b_q
connect -port $driver$dut.copy_c_q Q stored_c_q
connect -set dut.copy_a_q forced_a
connect -set dut.copy_b_q forced_b
connect -set dut.copy_c_q forced_c
prep -top iv_tmr_reg_formal
check -assert

[files]
rtl/iv_tmr_reg.sv
tests/formal/tmr_reg/iv_tmr_reg_formal.sv
