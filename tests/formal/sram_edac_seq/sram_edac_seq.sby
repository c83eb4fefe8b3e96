[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top sram_edac_seq_formal sram_edac_pkg.sv iv_reset_sync.sv iv_tmr_reg.sv sram_edac_enc.sv sram_edac_dec.sv sram_edac_seq.sv sram_edac_seq_formal.sv
prep -top sram_edac_seq_formal
connect -set dut.u_state_tmr.copy_b_q dut.u_state_tmr.copy_a_q
connect -set dut.u_state_tmr.copy_c_q dut.u_state_tmr.copy_a_q

[files]
rtl/sram_edac_pkg.sv
rtl/iv_reset_sync.sv
rtl/iv_tmr_reg.sv
rtl/sram_edac_enc.sv
rtl/sram_edac_dec.sv
rtl/sram_edac_seq.sv
tests/formal/sram_edac_seq/sram_edac_seq_formal.sv
