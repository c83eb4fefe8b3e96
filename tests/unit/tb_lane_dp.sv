// Test wrapper of iv_lane_dp: the per-channel command information array is
// flattened into one packed vector (channel c in slice c) for the cocotb bench.
module tb_lane_dp
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8,
    localparam int unsigned InfoW = $bits(cmd_info_t)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  pool_rsp_t                      pool_dp_rsp_i,
    input  logic      [CHANNELS*InfoW-1:0] sched_dp_info_flat_i,
    output logic                           dp_wq_valid_o,
    output wq_entry_t                      dp_wq_entry_o,
    output logic                           dp_sched_abort_valid_o,
    output logic      [         ChanW-1:0] dp_sched_abort_chan_o,
    output logic                           tmr_mismatch_o
);

  cmd_info_t sched_dp_info[CHANNELS];

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_flatten
    assign sched_dp_info[chan] = sched_dp_info_flat_i[chan*InfoW+:InfoW];
  end

  iv_lane_dp #(
      .CHANNELS(CHANNELS)
  ) u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .pool_dp_rsp_i         (pool_dp_rsp_i),
      .sched_dp_info_i       (sched_dp_info),
      .dp_wq_valid_o         (dp_wq_valid_o),
      .dp_wq_entry_o         (dp_wq_entry_o),
      .dp_sched_abort_valid_o(dp_sched_abort_valid_o),
      .dp_sched_abort_chan_o (dp_sched_abort_chan_o),
      .tmr_mismatch_o        (tmr_mismatch_o)
  );

endmodule
