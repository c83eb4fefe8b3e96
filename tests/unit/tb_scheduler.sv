// Test wrapper of iv_scheduler with the real iv_group_checker beside it, wired
// as in the top. Per-channel array ports are flattened into packed vectors
// (channel c in slice c); the candidate and verdict are exposed for the bench.
module tb_scheduler
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8,
    parameter int unsigned NREG = 512,
    parameter int unsigned SLICE = 16,
    localparam int unsigned CmdW = $bits(cmd_t),
    localparam int unsigned InfoW = $bits(cmd_info_t),
    localparam int unsigned StatusW = $bits(chan_status_t),
    localparam int unsigned LevelW = 4
) (
    input logic clk_i,
    input logic rst_ni,
    // Command FIFOs
    input logic [CHANNELS-1:0] fifo_sched_head_valid_i,
    input logic [CHANNELS*LevelW-1:0] fifo_sched_level_flat_i,
    input logic [CHANNELS*CmdW-1:0] fifo_sched_head_flat_i,
    // Bits flipped in the raw head register this cycle (an upset the FIFO
    // corrects in place); the corrected head is fifo_sched_head_flat_i
    input logic [CHANNELS*CmdW-1:0] fifo_sched_head_flip_flat_i,
    input logic [CHANNELS-1:0] fifo_sched_head_ecc_err_i,
    output logic [CHANNELS-1:0] sched_fifo_pop_o,
    output logic [CHANNELS-1:0] sched_fifo_flush_o,
    // Candidate and verdict, observed
    output logic sched_chk_valid_o,
    output logic [ChanW-1:0] sched_chk_chan_o,
    output logic [CHANNELS-1:0] sched_chk_active_o,
    output chk_verdict_e chk_sched_verdict_o,
    output err_e chk_sched_err_o,
    output logic chk_sched_cancel_o,
    // Access sequencer
    output logic sched_seq_ctx_valid_o,
    output slice_ctx_t sched_seq_ctx_o,
    input logic seq_sched_ctx_ready_i,
    input logic seq_sched_rpt_valid_i,
    input slice_rpt_t seq_sched_rpt_i,
    output logic [CHANNELS-1:0] sched_seq_abort_o,
    // Lane datapath
    output logic [CHANNELS*InfoW-1:0] sched_dp_info_flat_o,
    input logic dp_sched_abort_valid_i,
    input logic [ChanW-1:0] dp_sched_abort_chan_i,
    input err_e dp_sched_abort_code_i,
    // Gather/scatter unit
    input logic gs_sched_abort_valid_i,
    input logic [ChanW-1:0] gs_sched_abort_chan_i,
    input err_e gs_sched_abort_code_i,
    // Write queue
    input logic wq_sched_retire_valid_i,
    input logic [ChanW-1:0] wq_sched_retire_chan_i,
    input logic wq_sched_retire_aborted_i,
    input logic wq_sched_write_valid_i,
    input logic [ChanW-1:0] wq_sched_write_chan_i,
    input logic [StepW-1:0] wq_sched_write_inc_i,
    input logic wq_sched_flag_valid_i,
    input logic [ChanW-1:0] wq_sched_flag_chan_i,
    input logic [FlagW-1:0] wq_sched_flags_i,
    // Front end
    input logic [CHANNELS-1:0] fe_sched_push_i,
    input logic [CHANNELS-1:0] fe_sched_resume_i,
    input logic [CHANNELS-1:0] fe_sched_flush_i,
    input logic [CHANNELS-1:0] fe_sched_clear_flags_i,
    output logic [CHANNELS*StatusW-1:0] sched_fe_status_flat_o,
    output logic [CHANNELS-1:0] sched_fe_done_o,
    output logic [CHANNELS-1:0] sched_fe_error_o,
    output logic [CHANNELS-1:0] sched_fe_flag_o,
    // Checker windows, locks and pool-window query
    input logic fe_chk_win_we_i,
    input logic [ChanW-1:0] fe_chk_win_chan_i,
    input logic fe_chk_win_sel_i,
    input logic [RegAddrW-1:0] fe_chk_win_base_i,
    input logic [RegAddrW-1:0] fe_chk_win_limit_i,
    input logic [CHANNELS-1:0] fe_chk_lock_set_i,
    output logic [CHANNELS-1:0] chk_fe_lock_o,
    output logic [CHANNELS*RegAddrW-1:0] chk_fe_rd_base_flat_o,
    output logic [CHANNELS*RegAddrW-1:0] chk_fe_rd_limit_flat_o,
    output logic [CHANNELS*RegAddrW-1:0] chk_fe_wr_base_flat_o,
    output logic [CHANNELS*RegAddrW-1:0] chk_fe_wr_limit_flat_o,
    input logic [RegAddrW-1:0] fe_chk_query_addr_i,
    output logic chk_fe_query_hit_o,
    input logic init_done_i,
    output logic sched_tmr_mismatch_o,
    output logic chk_tmr_mismatch_o
);

  cmd_t                        fifo_heads         [CHANNELS];
  cmd_t                        raw_heads          [CHANNELS];
  logic         [  LevelW-1:0] fifo_levels        [CHANNELS];
  logic         [CHANNELS-1:0] head_dirty;
  cmd_ranges_t                 obs_ranges         [CHANNELS];
  logic                        zero_count;
  cmd_info_t                   dp_info            [CHANNELS];
  chan_status_t                status             [CHANNELS];
  logic         [RegAddrW-1:0] rd_base            [CHANNELS];
  logic         [RegAddrW-1:0] rd_limit           [CHANNELS];
  logic         [RegAddrW-1:0] wr_base            [CHANNELS];
  logic         [RegAddrW-1:0] wr_limit           [CHANNELS];
  logic                        pick_valid;
  logic         [CHANNELS-1:0] pick_onehot;
  logic                        cand_ecc_err;
  logic         [CHANNELS-1:0] sched_chk_reserved;

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_flatten
    assign fifo_heads[chan] = fifo_sched_head_flat_i[chan*CmdW+:CmdW];
    assign fifo_levels[chan] = fifo_sched_level_flat_i[chan*LevelW+:LevelW];
    assign raw_heads[chan] = fifo_heads[chan] ^ fifo_sched_head_flip_flat_i[chan*CmdW+:CmdW];
    assign head_dirty[chan] = |fifo_sched_head_flip_flat_i[chan*CmdW+:CmdW];
    assign sched_dp_info_flat_o[chan*InfoW+:InfoW] = dp_info[chan];
    assign sched_fe_status_flat_o[chan*StatusW+:StatusW] = status[chan];
    assign chk_fe_rd_base_flat_o[chan*RegAddrW+:RegAddrW] = rd_base[chan];
    assign chk_fe_rd_limit_flat_o[chan*RegAddrW+:RegAddrW] = rd_limit[chan];
    assign chk_fe_wr_base_flat_o[chan*RegAddrW+:RegAddrW] = wr_base[chan];
    assign chk_fe_wr_limit_flat_o[chan*RegAddrW+:RegAddrW] = wr_limit[chan];
  end

  iv_scheduler #(
      .CHANNELS(CHANNELS),
      .NREG    (NREG),
      .SLICE   (SLICE)
  ) u_dut (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .fifo_sched_head_valid_i  (fifo_sched_head_valid_i),
      .fifo_sched_level_i       (fifo_levels),
      .fifo_sched_head_dirty_i  (head_dirty),
      .fifo_sched_head_ecc_err_i(fifo_sched_head_ecc_err_i),
      .fifo_sched_head_fixed_i  (fifo_heads),
      .sched_fifo_pop_o         (sched_fifo_pop_o),
      .sched_fifo_flush_o       (sched_fifo_flush_o),
      .sched_chk_pick_valid_o   (pick_valid),
      .sched_chk_pick_onehot_o  (pick_onehot),
      .sched_chk_valid_o        (sched_chk_valid_o),
      .sched_chk_chan_o         (sched_chk_chan_o),
      .sched_chk_ecc_err_o      (cand_ecc_err),
      .sched_chk_active_o       (sched_chk_active_o),
      .sched_chk_reserved_o     (sched_chk_reserved),
      .chk_sched_verdict_i      (chk_sched_verdict_o),
      .chk_sched_err_i          (chk_sched_err_o),
      .chk_sched_cancel_i       (chk_sched_cancel_o),
      .chk_sched_zero_i         (zero_count),
      .sched_seq_ctx_valid_o    (sched_seq_ctx_valid_o),
      .sched_seq_ctx_o          (sched_seq_ctx_o),
      .seq_sched_ctx_ready_i    (seq_sched_ctx_ready_i),
      .seq_sched_rpt_valid_i    (seq_sched_rpt_valid_i),
      .seq_sched_rpt_i          (seq_sched_rpt_i),
      .sched_seq_abort_o        (sched_seq_abort_o),
      .sched_dp_info_o          (dp_info),
      .dp_sched_abort_valid_i   (dp_sched_abort_valid_i),
      .dp_sched_abort_chan_i    (dp_sched_abort_chan_i),
      .dp_sched_abort_code_i    (dp_sched_abort_code_i),
      .gs_sched_abort_valid_i   (gs_sched_abort_valid_i),
      .gs_sched_abort_chan_i    (gs_sched_abort_chan_i),
      .gs_sched_abort_code_i    (gs_sched_abort_code_i),
      .wq_sched_retire_valid_i  (wq_sched_retire_valid_i),
      .wq_sched_retire_chan_i   (wq_sched_retire_chan_i),
      .wq_sched_retire_aborted_i(wq_sched_retire_aborted_i),
      .wq_sched_write_valid_i   (wq_sched_write_valid_i),
      .wq_sched_write_chan_i    (wq_sched_write_chan_i),
      .wq_sched_write_inc_i     (wq_sched_write_inc_i),
      .wq_sched_flag_valid_i    (wq_sched_flag_valid_i),
      .wq_sched_flag_chan_i     (wq_sched_flag_chan_i),
      .wq_sched_flags_i         (wq_sched_flags_i),
      .fe_sched_push_i          (fe_sched_push_i),
      .fe_sched_resume_i        (fe_sched_resume_i),
      .fe_sched_flush_i         (fe_sched_flush_i),
      .fe_sched_clear_flags_i   (fe_sched_clear_flags_i),
      .sched_fe_status_o        (status),
      .sched_fe_done_o          (sched_fe_done_o),
      .sched_fe_error_o         (sched_fe_error_o),
      .sched_fe_flag_o          (sched_fe_flag_o),
      .init_done_i              (init_done_i),
      .tmr_mismatch_o           (sched_tmr_mismatch_o)
  );

  iv_group_checker #(
      .CHANNELS(CHANNELS),
      .NREG    (NREG)
  ) u_checker (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .fifo_chk_head_i        (raw_heads),
      .fifo_chk_head_dirty_i  (head_dirty),
      .sched_chk_pick_valid_i (pick_valid),
      .sched_chk_pick_onehot_i(pick_onehot),
      .sched_chk_valid_i      (sched_chk_valid_o),
      .sched_chk_chan_i       (sched_chk_chan_o),
      .sched_chk_ecc_err_i    (cand_ecc_err),
      .sched_chk_active_i     (sched_chk_active_o),
      .sched_chk_reserved_i   (sched_chk_reserved),
      .chk_sched_verdict_o    (chk_sched_verdict_o),
      .chk_sched_err_o        (chk_sched_err_o),
      .chk_sched_cancel_o     (chk_sched_cancel_o),
      .chk_sched_zero_o       (zero_count),
      .chk_obs_ranges_o       (obs_ranges),
      .fe_chk_win_we_i        (fe_chk_win_we_i),
      .fe_chk_win_chan_i      (fe_chk_win_chan_i),
      .fe_chk_win_sel_i       (fe_chk_win_sel_i),
      .fe_chk_win_base_i      (fe_chk_win_base_i),
      .fe_chk_win_limit_i     (fe_chk_win_limit_i),
      .fe_chk_lock_set_i      (fe_chk_lock_set_i),
      .chk_fe_lock_o          (chk_fe_lock_o),
      .chk_fe_rd_base_o       (rd_base),
      .chk_fe_rd_limit_o      (rd_limit),
      .chk_fe_wr_base_o       (wr_base),
      .chk_fe_wr_limit_o      (wr_limit),
      .fe_chk_query_addr_i    (fe_chk_query_addr_i),
      .chk_fe_query_hit_o     (chk_fe_query_hit_o),
      .tmr_mismatch_o         (chk_tmr_mismatch_o)
  );

endmodule
