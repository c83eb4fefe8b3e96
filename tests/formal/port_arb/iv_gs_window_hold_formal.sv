// Formal wrapper of iv_gs_unit for the premise of the bus window bound: with
// every input free, the unit never takes a write-queue credit (commits a
// write unit) while a pool window request stands at the port.
module iv_gs_window_hold_formal
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8,
    parameter int unsigned NREG     = 512,
    parameter int unsigned SLICE    = 16
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        seq_gs_start_i,
    input logic      [      ChanW-1:0] seq_gs_chan_i,
    input logic      [      StepW-1:0] seq_gs_next_step_i,
    input logic                        seq_gs_run_i,
    input logic                        seq_gs_pre_live_i,
    input logic                        seq_gs_credit_avail_i,
    input logic                        fe_gs_win_req_i,
    input cmd_info_t                   sched_gs_info_i      [CHANNELS],
    input logic      [MaxChannels-1:0] sched_gs_abort_i,
    input logic                        arb_gs_grant_i,
    input pool_rsp_t                   pool_gs_rsp_i,
    input logic                        wq_gs_ready_i
);

  logic                  credit_take;
  logic                  done_unused;
  logic      [StepW-1:0] next_step_unused;
  logic                  all_issued_unused;
  logic                  arb_valid_unused;
  pool_req_t             arb_req_unused;
  logic                  wq_valid_unused;
  wq_entry_t             wq_entry_unused;
  logic                  abort_valid_unused;
  logic      [ChanW-1:0] abort_chan_unused;
  err_e                  abort_code_unused;
  logic                  parity_err_unused;
  logic                  tmr_mismatch_unused;

  iv_gs_unit #(
      .CHANNELS(CHANNELS),
      .NREG    (NREG),
      .SLICE   (SLICE)
  ) dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .seq_gs_start_i        (seq_gs_start_i),
      .seq_gs_chan_i         (seq_gs_chan_i),
      .seq_gs_next_step_i    (seq_gs_next_step_i),
      .seq_gs_run_i          (seq_gs_run_i),
      .seq_gs_pre_live_i     (seq_gs_pre_live_i),
      .seq_gs_credit_avail_i (seq_gs_credit_avail_i),
      .gs_seq_credit_take_o  (credit_take),
      .fe_gs_win_req_i       (fe_gs_win_req_i),
      .gs_seq_done_o         (done_unused),
      .gs_seq_next_step_o    (next_step_unused),
      .gs_seq_all_issued_o   (all_issued_unused),
      .sched_gs_info_i       (sched_gs_info_i),
      .sched_gs_abort_i      (sched_gs_abort_i),
      .gs_arb_valid_o        (arb_valid_unused),
      .gs_arb_req_o          (arb_req_unused),
      .arb_gs_grant_i        (arb_gs_grant_i),
      .pool_gs_rsp_i         (pool_gs_rsp_i),
      .gs_wq_valid_o         (wq_valid_unused),
      .gs_wq_entry_o         (wq_entry_unused),
      .wq_gs_ready_i         (wq_gs_ready_i),
      .gs_sched_abort_valid_o(abort_valid_unused),
      .gs_sched_abort_chan_o (abort_chan_unused),
      .gs_sched_abort_code_o (abort_code_unused),
      .gs_fe_parity_err_o    (parity_err_unused),
      .tmr_mismatch_o        (tmr_mismatch_unused)
  );

  // The proof starts in reset.
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
  end

  // In every state and for every input: a credit needs a free one and no
  // window request.
  always_comb begin
    p_no_take_while_window_req : assert (!(credit_take && fe_gs_win_req_i));
    p_take_needs_credit : assert (!credit_take || seq_gs_credit_avail_i);
  end

endmodule
