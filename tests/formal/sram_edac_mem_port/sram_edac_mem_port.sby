[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G NUM_DEPTHS=3 --top sram_edac_mem_port_formal sram_edac_pkg.sv iv_tmr_reg.sv sram_edac_enc.sv sram_edac_mem_port.sv sram_edac_mem_port_formal.sv
prep -top sram_edac_mem_port_formal
connect -set g_depth[0].dut.u_queue_tmr.copy_b_q g_depth[0].dut.u_queue_tmr.copy_a_q
connect -set g_depth[0].dut.u_queue_tmr.copy_c_q g_depth[0].dut.u_queue_tmr.copy_a_q
connect -set g_depth[1].dut.u_queue_tmr.copy_b_q g_depth[1].dut.u_queue_tmr.copy_a_q
connect -set g_depth[1].dut.u_queue_tmr.copy_c_q g_depth[1].dut.u_queue_tmr.copy_a_q
connect -set g_depth[2].dut.u_queue_tmr.copy_b_q g_depth[2].dut.u_queue_tmr.copy_a_q
connect -set g_depth[2].dut.u_queue_tmr.copy_c_q g_depth[2].dut.u_queue_tmr.copy_a_q

[files]
rtl/sram_edac_pkg.sv
rtl/iv_tmr_reg.sv
rtl/sram_edac_enc.sv
rtl/sram_edac_mem_port.sv
tests/formal/sram_edac_mem_port/sram_edac_mem_port_formal.sv
