// Synthesis file list: package first, then the units, then the top.
rtl/iv_pkg.sv
rtl/iv_reset_sync.sv
rtl/iv_tmr_reg.sv
rtl/iv_secded_enc.sv
rtl/iv_secded_dec.sv
rtl/iv_sram_wrap.sv
rtl/iv_pool.sv
rtl/iv_port_arb.sv
rtl/iv_fix_queue.sv
rtl/iv_scrubber.sv
rtl/iv_zeroize.sv
rtl/iv_store_sram_wrap.sv
rtl/iv_cmd_fifo.sv
rtl/iv_cmd_store.sv
rtl/iv_group_checker.sv
rtl/iv_scheduler.sv
rtl/iv_access_seq.sv
rtl/iv_gs_fifo.sv
rtl/iv_gs_unit.sv
rtl/iv_simd_mul.sv
rtl/iv_lane_dp.sv
rtl/iv_write_queue.sv
rtl/iv_fe_sat_counter.sv
rtl/iv_frontend.sv
rtl/iron_vector.sv
