// Test wrapper of iv_frontend: per-channel array ports flattened into packed
// vectors (channel c in slice c), plus the two combinational neighbours a
// cocotb bench cannot model in time: the pool port grant and the group
// checker's pool-window query against a set of bench-driven active ranges.
module tb_frontend
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8,
    parameter int unsigned NREG = 512,
    parameter int unsigned SLICE = 16,
    parameter int unsigned FIFO_DEPTH = 4,
    parameter int unsigned SCRUB_INTERVAL = 64,
    localparam int unsigned StatusW = $bits(chan_status_t),
    localparam int unsigned LevelW = 4,
    localparam int unsigned TbRanges = 4
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Wishbone B4 pipelined slave
    input  logic                              wb_cyc_i,
    input  logic                              wb_stb_i,
    input  logic                              wb_we_i,
    input  logic      [           WbAdrW-1:0] wb_adr_i,
    input  logic      [          WbDataW-1:0] wb_dat_i,
    input  logic      [           WbSelW-1:0] wb_sel_i,
    output logic      [          WbDataW-1:0] wb_dat_o,
    output logic                              wb_ack_o,
    output logic                              wb_err_o,
    output logic                              wb_stall_o,
    // Command FIFOs
    output logic      [         CHANNELS-1:0] fe_fifo_push_o,
    output cmd_t                              fe_fifo_cmd_o,
    input  logic      [         CHANNELS-1:0] fifo_fe_full_i,
    input  logic      [  CHANNELS*LevelW-1:0] fifo_fe_level_flat_i,
    // Scheduler
    output logic      [         CHANNELS-1:0] fe_sched_resume_o,
    output logic      [         CHANNELS-1:0] fe_sched_flush_o,
    output logic      [         CHANNELS-1:0] fe_sched_clear_flags_o,
    input  logic      [ CHANNELS*StatusW-1:0] sched_fe_status_flat_i,
    input  logic      [         CHANNELS-1:0] sched_fe_done_i,
    input  logic      [         CHANNELS-1:0] sched_fe_error_i,
    input  logic      [         CHANNELS-1:0] sched_fe_flag_i,
    // Group checker windows and locks
    output logic                              fe_chk_win_we_o,
    output logic      [            ChanW-1:0] fe_chk_win_chan_o,
    output logic                              fe_chk_win_sel_o,
    output logic      [         RegAddrW-1:0] fe_chk_win_base_o,
    output logic      [         RegAddrW-1:0] fe_chk_win_limit_o,
    output logic      [         CHANNELS-1:0] fe_chk_lock_set_o,
    input  logic      [         CHANNELS-1:0] chk_fe_lock_i,
    input  logic      [CHANNELS*RegAddrW-1:0] chk_fe_rd_base_flat_i,
    input  logic      [CHANNELS*RegAddrW-1:0] chk_fe_rd_limit_flat_i,
    input  logic      [CHANNELS*RegAddrW-1:0] chk_fe_wr_base_flat_i,
    input  logic      [CHANNELS*RegAddrW-1:0] chk_fe_wr_limit_flat_i,
    // Pool window query: active ranges held by the bench, hit observed
    output logic      [         RegAddrW-1:0] fe_chk_query_addr_o,
    input  logic      [         TbRanges-1:0] tb_range_valid_i,
    input  logic      [TbRanges*RegAddrW-1:0] tb_range_head_flat_i,
    input  logic      [TbRanges*RegAddrW-1:0] tb_range_tail_flat_i,
    output logic                              chk_fe_query_hit_o,
    // Pool port: the bench says whether the port is free this cycle
    output logic                              fe_arb_valid_o,
    output pool_req_t                         fe_arb_req_o,
    input  logic                              tb_port_free_i,
    output logic                              arb_fe_grant_o,
    input  pool_rsp_t                         pool_fe_rsp_i,
    // Global page sources
    output logic                              fe_scrub_enable_o,
    input  logic      [         RegAddrW-1:0] scrub_fe_addr_i,
    input  logic      [                 31:0] scrub_fe_sweeps_i,
    input  logic      [                 31:0] scrub_fe_uncorr_count_i,
    input  logic      [         RegAddrW-1:0] scrub_fe_last_addr_i,
    input  logic      [           CheckW-1:0] scrub_fe_last_syndrome_i,
    input  logic                              fix_fe_writeback_i,
    input  logic                              fix_fe_drop_i,
    input  logic                              tmr_fe_mismatch_i,
    input  logic                              init_done_i,
    input  logic                              gs_fe_parity_err_i,
    input  logic                              dp_fe_acc_corr_i,
    input  logic                              dp_fe_acc_uncorr_i,
    input  logic                              store_fe_busy_i,
    // Interrupts
    output logic      [         CHANNELS-1:0] irq_o,
    output logic                              irq_fault_o
);

  logic         [  LevelW-1:0] fifo_level[CHANNELS];
  chan_status_t                status    [CHANNELS];
  logic         [RegAddrW-1:0] rd_base   [CHANNELS];
  logic         [RegAddrW-1:0] rd_limit  [CHANNELS];
  logic         [RegAddrW-1:0] wr_base   [CHANNELS];
  logic         [RegAddrW-1:0] wr_limit  [CHANNELS];
  logic         [TbRanges-1:0] range_hit;

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_flatten
    assign fifo_level[chan] = fifo_fe_level_flat_i[chan*LevelW+:LevelW];
    assign status[chan] = sched_fe_status_flat_i[chan*StatusW+:StatusW];
    assign rd_base[chan] = chk_fe_rd_base_flat_i[chan*RegAddrW+:RegAddrW];
    assign rd_limit[chan] = chk_fe_rd_limit_flat_i[chan*RegAddrW+:RegAddrW];
    assign wr_base[chan] = chk_fe_wr_base_flat_i[chan*RegAddrW+:RegAddrW];
    assign wr_limit[chan] = chk_fe_wr_limit_flat_i[chan*RegAddrW+:RegAddrW];
  end

  // The checker's query is combinational on the query address, as in the top.
  for (genvar range = 0; range < TbRanges; range++) begin : g_query
    assign range_hit[range] = tb_range_valid_i[range]
        && (fe_chk_query_addr_o >= tb_range_head_flat_i[range*RegAddrW+:RegAddrW])
        && (fe_chk_query_addr_o <= tb_range_tail_flat_i[range*RegAddrW+:RegAddrW]);
  end
  assign chk_fe_query_hit_o = |range_hit;

  // The port arbiter grants a flopped request combinationally when no higher
  // requester holds the port.
  assign arb_fe_grant_o = fe_arb_valid_o && tb_port_free_i;

  iv_frontend #(
      .CHANNELS      (CHANNELS),
      .NREG          (NREG),
      .SLICE         (SLICE),
      .FIFO_DEPTH    (FIFO_DEPTH),
      .SCRUB_INTERVAL(SCRUB_INTERVAL)
  ) u_dut (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .wb_cyc_i                (wb_cyc_i),
      .wb_stb_i                (wb_stb_i),
      .wb_we_i                 (wb_we_i),
      .wb_adr_i                (wb_adr_i),
      .wb_dat_i                (wb_dat_i),
      .wb_sel_i                (wb_sel_i),
      .wb_dat_o                (wb_dat_o),
      .wb_ack_o                (wb_ack_o),
      .wb_err_o                (wb_err_o),
      .wb_stall_o              (wb_stall_o),
      .fe_fifo_push_o          (fe_fifo_push_o),
      .fe_fifo_cmd_o           (fe_fifo_cmd_o),
      .fifo_fe_full_i          (fifo_fe_full_i),
      .fifo_fe_level_i         (fifo_level),
      .fe_sched_resume_o       (fe_sched_resume_o),
      .fe_sched_flush_o        (fe_sched_flush_o),
      .fe_sched_clear_flags_o  (fe_sched_clear_flags_o),
      .sched_fe_status_i       (status),
      .sched_fe_done_i         (sched_fe_done_i),
      .sched_fe_error_i        (sched_fe_error_i),
      .sched_fe_flag_i         (sched_fe_flag_i),
      .fe_chk_win_we_o         (fe_chk_win_we_o),
      .fe_chk_win_chan_o       (fe_chk_win_chan_o),
      .fe_chk_win_sel_o        (fe_chk_win_sel_o),
      .fe_chk_win_base_o       (fe_chk_win_base_o),
      .fe_chk_win_limit_o      (fe_chk_win_limit_o),
      .fe_chk_lock_set_o       (fe_chk_lock_set_o),
      .chk_fe_lock_i           (chk_fe_lock_i),
      .chk_fe_rd_base_i        (rd_base),
      .chk_fe_rd_limit_i       (rd_limit),
      .chk_fe_wr_base_i        (wr_base),
      .chk_fe_wr_limit_i       (wr_limit),
      .fe_chk_query_addr_o     (fe_chk_query_addr_o),
      .chk_fe_query_hit_i      (chk_fe_query_hit_o),
      .fe_arb_valid_o          (fe_arb_valid_o),
      .fe_arb_req_o            (fe_arb_req_o),
      .arb_fe_grant_i          (arb_fe_grant_o),
      .pool_fe_rsp_i           (pool_fe_rsp_i),
      .fe_scrub_enable_o       (fe_scrub_enable_o),
      .scrub_fe_addr_i         (scrub_fe_addr_i),
      .scrub_fe_sweeps_i       (scrub_fe_sweeps_i),
      .scrub_fe_uncorr_count_i (scrub_fe_uncorr_count_i),
      .scrub_fe_last_addr_i    (scrub_fe_last_addr_i),
      .scrub_fe_last_syndrome_i(scrub_fe_last_syndrome_i),
      .fix_fe_writeback_i      (fix_fe_writeback_i),
      .fix_fe_drop_i           (fix_fe_drop_i),
      .tmr_fe_mismatch_i       (tmr_fe_mismatch_i),
      .init_done_i             (init_done_i),
      .gs_fe_parity_err_i      (gs_fe_parity_err_i),
      .dp_fe_acc_corr_i        (dp_fe_acc_corr_i),
      .dp_fe_acc_uncorr_i      (dp_fe_acc_uncorr_i),
      .store_fe_busy_i         (store_fe_busy_i),
      .irq_o                   (irq_o),
      .irq_fault_o             (irq_fault_o)
  );

endmodule
