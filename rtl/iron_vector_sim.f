// Simulation file list: the synthesis list, the bound checkers and the
// project's SRAM macro models.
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
tests/sram_models/iv_sram_model_core.sv
tests/sram_models/RM_IHPSG13_1P_512x64_c2_bm_bist.sv
tests/sram_models/RM_IHPSG13_1P_512x8_c3_bm_bist.sv
tests/sram_models/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
tests/sram_models/RM_IHPSG13_1P_256x8_c3_bm_bist.sv
tests/sram_models/RM_IHPSG13_1P_1024x64_c2_bm_bist.sv
tests/sram_models/RM_IHPSG13_1P_1024x8_c2_bm_bist.sv
tests/sram_models/RM_IHPSG13_1P_64x64_c2_bm_bist.sv
rtl/sva/iv_sva_arm.sv
rtl/sva/iv_tmr_reg_checker.sv
rtl/sva/iv_pool_checker.sv
rtl/sva/iv_port_arb_checker.sv
rtl/sva/iv_fix_queue_checker.sv
rtl/sva/iv_scrubber_checker.sv
rtl/sva/iv_zeroize_checker.sv
rtl/sva/iv_cmd_fifo_checker.sv
rtl/sva/iv_cmd_store_checker.sv
rtl/sva/iv_group_checker_checker.sv
rtl/sva/iv_scheduler_checker.sv
rtl/sva/iv_access_seq_checker.sv
rtl/sva/iv_gs_unit_checker.sv
rtl/sva/iv_lane_dp_checker.sv
rtl/sva/iv_write_queue_checker.sv
rtl/sva/iv_frontend_checker.sv
rtl/sva/iron_vector_checker.sv
rtl/sva/iv_cover_points.sv
