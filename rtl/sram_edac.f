// sram_edac synthesis file list: package first, the shared primitives, the
// units, then the top.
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
