// sram_edac simulation file list: the synthesis list and the bound checkers.
// The tests pass the asynchronous SRAM model (tests/sram_edac/sram_async_model.sv)
// separately, with their own bench top.
rtl/sram_edac_pkg.sv
rtl/iv_reset_sync.sv
rtl/iv_tmr_reg.sv
rtl/sram_edac_enc.sv
rtl/sram_edac_dec.sv
rtl/sram_edac_regs.sv
rtl/sram_edac_mem_port.sv
rtl/sram_edac_scrub.sv
rtl/sram_edac_seq.sv
rtl/sram_edac.sv
rtl/sva/iv_sva_arm.sv
rtl/sva/iv_tmr_reg_checker.sv
rtl/sva/sram_edac_regs_checker.sv
rtl/sva/sram_edac_mem_port_checker.sv
rtl/sva/sram_edac_scrub_checker.sv
rtl/sva/sram_edac_seq_checker.sv
