// Test wrapper of iv_group_checker: the per-channel array ports, the raw FIFO
// heads and the exported ranges among them, are flattened into packed vectors
// (channel c in slice c) so the cocotb bench can drive and read them.
module tb_group_checker
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8,
    parameter int unsigned NREG = 512,
    localparam int unsigned RangesW = $bits(cmd_ranges_t),
    localparam int unsigned CmdW = $bits(cmd_t)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [CHANNELS*CmdW-1:0] fifo_chk_head_flat_i,
    input logic [CHANNELS-1:0] fifo_chk_head_dirty_i,
    input logic sched_chk_pick_valid_i,
    input logic [CHANNELS-1:0] sched_chk_pick_onehot_i,
    input logic sched_chk_valid_i,
    input logic [ChanW-1:0] sched_chk_chan_i,
    input logic sched_chk_ecc_err_i,
    input logic [CHANNELS-1:0] sched_chk_active_i,
    input logic [CHANNELS-1:0] sched_chk_reserved_i,
    output chk_verdict_e chk_sched_verdict_o,
    output err_e chk_sched_err_o,
    output logic chk_sched_cancel_o,
    output logic chk_sched_zero_o,
    output logic [CHANNELS*RangesW-1:0] chk_obs_ranges_flat_o,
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
    output logic tmr_mismatch_o
);

  cmd_t                       fifo_heads[CHANNELS];
  cmd_ranges_t                obs_ranges[CHANNELS];
  logic        [RegAddrW-1:0] rd_base   [CHANNELS];
  logic        [RegAddrW-1:0] rd_limit  [CHANNELS];
  logic        [RegAddrW-1:0] wr_base   [CHANNELS];
  logic        [RegAddrW-1:0] wr_limit  [CHANNELS];

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_flatten
    assign fifo_heads[chan] = fifo_chk_head_flat_i[chan*CmdW+:CmdW];
    assign chk_obs_ranges_flat_o[chan*RangesW+:RangesW] = obs_ranges[chan];
    assign chk_fe_rd_base_flat_o[chan*RegAddrW+:RegAddrW] = rd_base[chan];
    assign chk_fe_rd_limit_flat_o[chan*RegAddrW+:RegAddrW] = rd_limit[chan];
    assign chk_fe_wr_base_flat_o[chan*RegAddrW+:RegAddrW] = wr_base[chan];
    assign chk_fe_wr_limit_flat_o[chan*RegAddrW+:RegAddrW] = wr_limit[chan];
  end

  iv_group_checker #(
      .CHANNELS(CHANNELS),
      .NREG    (NREG)
  ) u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .fifo_chk_head_i        (fifo_heads),
      .fifo_chk_head_dirty_i  (fifo_chk_head_dirty_i),
      .sched_chk_pick_valid_i (sched_chk_pick_valid_i),
      .sched_chk_pick_onehot_i(sched_chk_pick_onehot_i),
      .sched_chk_valid_i      (sched_chk_valid_i),
      .sched_chk_chan_i       (sched_chk_chan_i),
      .sched_chk_ecc_err_i    (sched_chk_ecc_err_i),
      .sched_chk_active_i     (sched_chk_active_i),
      .sched_chk_reserved_i   (sched_chk_reserved_i),
      .chk_sched_verdict_o    (chk_sched_verdict_o),
      .chk_sched_err_o        (chk_sched_err_o),
      .chk_sched_cancel_o     (chk_sched_cancel_o),
      .chk_sched_zero_o       (chk_sched_zero_o),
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
      .tmr_mismatch_o         (tmr_mismatch_o)
  );

endmodule
