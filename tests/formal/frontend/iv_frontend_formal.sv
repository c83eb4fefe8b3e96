// Formal wrapper of iv_frontend: exactly one ACK or ERR per accepted request
// and the ERR cases, against the address map decoded here from the
// specification. The port arbiter and the pool are reduced to their bounds.
module iv_frontend_formal
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8,
    parameter int unsigned NREG = 512,
    localparam int unsigned LevelW = 4
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        wb_cyc_i,
    input logic                        wb_stb_i,
    input logic                        wb_we_i,
    input logic         [  WbAdrW-1:0] wb_adr_i,
    input logic         [ WbDataW-1:0] wb_dat_i,
    input logic         [  WbSelW-1:0] wb_sel_i,
    input logic         [CHANNELS-1:0] fifo_fe_full_i,
    input logic         [  LevelW-1:0] fifo_fe_level_i         [CHANNELS],
    input logic         [CHANNELS-1:0] fifo_fe_corrected_i,
    input chan_status_t                sched_fe_status_i       [CHANNELS],
    input logic         [CHANNELS-1:0] sched_fe_done_i,
    input logic         [CHANNELS-1:0] sched_fe_error_i,
    input logic         [CHANNELS-1:0] sched_fe_flag_i,
    input logic         [CHANNELS-1:0] chk_fe_lock_i,
    input logic         [RegAddrW-1:0] chk_fe_rd_base_i        [CHANNELS],
    input logic         [RegAddrW-1:0] chk_fe_rd_limit_i       [CHANNELS],
    input logic         [RegAddrW-1:0] chk_fe_wr_base_i        [CHANNELS],
    input logic         [RegAddrW-1:0] chk_fe_wr_limit_i       [CHANNELS],
    input logic                        chk_fe_query_hit_i,
    input logic                        arb_fe_grant_i,
    // Pool response fields left open by the abstraction
    input logic                        rsp_other_valid_i,
    input src_e                        rsp_other_src_i,
    input logic                        rsp_corrected_i,
    input logic                        rsp_uncorrectable_i,
    input logic         [   DataW-1:0] rsp_data_i,
    input logic         [  CheckW-1:0] rsp_syndrome_i,
    input logic         [RegAddrW-1:0] scrub_fe_addr_i,
    input logic         [        31:0] scrub_fe_sweeps_i,
    input logic         [        31:0] scrub_fe_uncorr_count_i,
    input logic         [RegAddrW-1:0] scrub_fe_last_addr_i,
    input logic         [  CheckW-1:0] scrub_fe_last_syndrome_i,
    input logic                        fix_fe_writeback_i,
    input logic                        fix_fe_drop_i,
    input logic                        tmr_fe_mismatch_i,
    input logic                        init_done_i,
    input logic                        gs_fe_parity_err_i,
    input logic                        dp_fe_acc_corr_i,
    input logic                        dp_fe_acc_uncorr_i,
    input logic                        store_fe_busy_i
);

  // The specification's bus window bound: a pool window request is granted
  // within 16 cycles.
  localparam int unsigned GrantBound = 16;
  localparam int unsigned PoolLatency = 3;
  // Accept to response of a window access: one cycle of range check, the
  // grant bound, the read latency, the response cycle.
  localparam int unsigned ResponseBound = 1 + 1 + GrantBound + PoolLatency + 1;
  localparam int unsigned WaitW = 5;

  logic      [ WbDataW-1:0] wb_dat_o;
  logic                     wb_ack_o;
  logic                     wb_err_o;
  logic                     wb_stall_o;
  logic      [CHANNELS-1:0] fe_fifo_push;
  cmd_t                     fe_fifo_cmd_unused;
  logic      [CHANNELS-1:0] fe_resume;
  logic      [CHANNELS-1:0] fe_flush;
  logic      [CHANNELS-1:0] fe_clear_flags;
  logic                     fe_win_we;
  logic      [   ChanW-1:0] fe_win_chan_unused;
  logic                     fe_win_sel_unused;
  logic      [RegAddrW-1:0] fe_win_base_unused;
  logic      [RegAddrW-1:0] fe_win_limit_unused;
  logic      [CHANNELS-1:0] fe_lock_set;
  logic      [RegAddrW-1:0] fe_query_addr_unused;
  logic                     fe_arb_valid;
  pool_req_t                fe_arb_req;
  pool_rsp_t                pool_rsp;
  logic                     fe_scrub_enable_unused;
  logic      [CHANNELS-1:0] irq_unused;
  logic                     irq_fault_unused;

  iv_frontend #(
      .CHANNELS(CHANNELS),
      .NREG    (NREG)
  ) dut (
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
      .fe_fifo_push_o          (fe_fifo_push),
      .fe_fifo_cmd_o           (fe_fifo_cmd_unused),
      .fifo_fe_full_i          (fifo_fe_full_i),
      .fifo_fe_level_i         (fifo_fe_level_i),
      .fifo_fe_corrected_i     (fifo_fe_corrected_i),
      .fe_sched_resume_o       (fe_resume),
      .fe_sched_flush_o        (fe_flush),
      .fe_sched_clear_flags_o  (fe_clear_flags),
      .sched_fe_status_i       (sched_fe_status_i),
      .sched_fe_done_i         (sched_fe_done_i),
      .sched_fe_error_i        (sched_fe_error_i),
      .sched_fe_flag_i         (sched_fe_flag_i),
      .fe_chk_win_we_o         (fe_win_we),
      .fe_chk_win_chan_o       (fe_win_chan_unused),
      .fe_chk_win_sel_o        (fe_win_sel_unused),
      .fe_chk_win_base_o       (fe_win_base_unused),
      .fe_chk_win_limit_o      (fe_win_limit_unused),
      .fe_chk_lock_set_o       (fe_lock_set),
      .chk_fe_lock_i           (chk_fe_lock_i),
      .chk_fe_rd_base_i        (chk_fe_rd_base_i),
      .chk_fe_rd_limit_i       (chk_fe_rd_limit_i),
      .chk_fe_wr_base_i        (chk_fe_wr_base_i),
      .chk_fe_wr_limit_i       (chk_fe_wr_limit_i),
      .fe_chk_query_addr_o     (fe_query_addr_unused),
      .chk_fe_query_hit_i      (chk_fe_query_hit_i),
      .fe_arb_valid_o          (fe_arb_valid),
      .fe_arb_req_o            (fe_arb_req),
      .arb_fe_grant_i          (arb_fe_grant_i),
      .pool_fe_rsp_i           (pool_rsp),
      .fe_scrub_enable_o       (fe_scrub_enable_unused),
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
      .irq_o                   (irq_unused),
      .irq_fault_o             (irq_fault_unused)
  );

  // Pool abstraction (unit interfaces, iv_pool): the bus window's read
  // granted in t answers in t + 3 with source BUS; other sources' responses
  // come at any time but never with source BUS (the window is the only bus
  // requester).
  logic [PoolLatency-1:0] bus_read_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_read_pipe_q <= '0;
    end else begin
      bus_read_pipe_q <= {
        bus_read_pipe_q[PoolLatency-2:0], fe_arb_valid && arb_fe_grant_i && !fe_arb_req.we
      };
    end
  end

  always_comb begin
    pool_rsp               = '0;
    pool_rsp.valid         = bus_read_pipe_q[PoolLatency-1] || rsp_other_valid_i;
    pool_rsp.src           = bus_read_pipe_q[PoolLatency-1] ? SRC_BUS : rsp_other_src_i;
    pool_rsp.data          = rsp_data_i;
    pool_rsp.syndrome      = rsp_syndrome_i;
    pool_rsp.corrected     = rsp_corrected_i;
    pool_rsp.uncorrectable = rsp_uncorrectable_i;
  end

  // Address map of the specification, decoded here.
  localparam logic [WbAdrW-1:0] GlobalPageBase = 16'h0800;
  localparam logic [WbAdrW-1:0] PoolWindowBase = 16'h1000;
  localparam logic [4:0] ChanRegLast = 5'd10;  // RETIRED at 0x50
  localparam logic [4:0] ChanRegCmdHi = 5'd1;
  localparam logic [4:0] ChanRegStatus = 5'd2;
  localparam logic [4:0] ChanRegErrDetail = 5'd3;
  localparam logic [4:0] ChanRegRdWindow = 5'd7;
  localparam logic [4:0] ChanRegWrWindow = 5'd8;
  localparam logic [4:0] ChanRegRetired = 5'd10;
  localparam logic [7:0] GlobRegLast = 8'd15;  // DATA_ECC at 0x78
  localparam logic [7:0] GlobRegScrubCtrl = 8'd2;
  localparam logic [7:0] GlobRegFaultStatus = 8'd10;
  localparam logic [7:0] GlobRegFaultEnable = 8'd11;

  logic        accept;
  logic        ref_is_chan;
  logic        ref_is_glob;
  logic        ref_is_pool;
  logic [ 2:0] ref_chan;
  logic [ 4:0] ref_chan_reg;
  logic [ 7:0] ref_glob_reg;
  logic [12:0] ref_pool_reg;
  logic        ref_chan_mapped;
  logic        ref_mapped;
  logic        ref_partial_sel;
  logic        ref_unmapped;
  logic        ref_locked;
  logic        ref_full;
  logic        ref_readonly;
  logic        ref_refused;

  assign accept = wb_cyc_i && wb_stb_i && !wb_stall_o;
  assign ref_is_pool = (wb_adr_i >= PoolWindowBase);
  assign ref_is_glob = (wb_adr_i >= GlobalPageBase) && !ref_is_pool;
  assign ref_is_chan = (wb_adr_i < GlobalPageBase);
  assign ref_chan = wb_adr_i[10:8];
  assign ref_chan_reg = wb_adr_i[7:3];
  assign ref_glob_reg = wb_adr_i[10:3];
  assign ref_pool_reg = wb_adr_i[15:3] - 13'h0200;
  assign ref_chan_mapped = ref_is_chan && (32'(ref_chan) < CHANNELS) &&
      (ref_chan_reg <= ChanRegLast);
  assign ref_mapped = (wb_adr_i[2:0] == '0) && (ref_chan_mapped ||
      (ref_is_glob && (ref_glob_reg <= GlobRegLast)) ||
      (ref_is_pool && (32'(ref_pool_reg) < NREG)));

  assign ref_partial_sel = (wb_sel_i != '1);
  assign ref_unmapped = !ref_mapped;
  assign ref_locked = ref_mapped && wb_we_i && ref_chan_mapped &&
      ((ref_chan_reg == ChanRegRdWindow) || (ref_chan_reg == ChanRegWrWindow)) &&
      chk_fe_lock_i[ref_chan];
  assign ref_full = ref_mapped && wb_we_i && ref_chan_mapped && (ref_chan_reg == ChanRegCmdHi) &&
      fifo_fe_full_i[ref_chan];
  assign ref_readonly = ref_mapped && wb_we_i && ((ref_chan_mapped &&
      ((ref_chan_reg == ChanRegStatus) || (ref_chan_reg == ChanRegErrDetail) ||
      (ref_chan_reg == ChanRegRetired))) || (ref_is_glob && (ref_glob_reg != GlobRegScrubCtrl) &&
      (ref_glob_reg != GlobRegFaultStatus) && (ref_glob_reg != GlobRegFaultEnable)));
  assign ref_refused = ref_partial_sel || ref_unmapped || ref_locked || ref_full || ref_readonly;

  // The request outstanding inside the current bus cycle and what the
  // specification says its answer is.
  logic             response;
  logic             outstanding_q;
  logic             exp_partial_sel_q;
  logic             exp_unmapped_q;
  logic             exp_locked_q;
  logic             exp_full_q;
  logic             exp_register_ok_q;
  logic [WaitW-1:0] wait_q;

  assign response = wb_ack_o || wb_err_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q     <= 1'b0;
      exp_partial_sel_q <= 1'b0;
      exp_unmapped_q    <= 1'b0;
      exp_locked_q      <= 1'b0;
      exp_full_q        <= 1'b0;
      exp_register_ok_q <= 1'b0;
      wait_q            <= '0;
    end else begin
      if (!wb_cyc_i) begin
        outstanding_q <= 1'b0;
      end else if (accept) begin
        outstanding_q <= 1'b1;
      end else if (response) begin
        outstanding_q <= 1'b0;
      end
      if (accept) begin
        exp_partial_sel_q <= ref_partial_sel;
        exp_unmapped_q    <= ref_unmapped;
        exp_locked_q      <= ref_locked;
        exp_full_q        <= ref_full;
        exp_register_ok_q <= !ref_refused && !ref_is_pool;
      end
      if (!wb_cyc_i || accept || response) begin
        wait_q <= '0;
      end else if (outstanding_q && (wait_q != '1)) begin
        wait_q <= wait_q + WaitW'(1);
      end
    end
  end

  // Side effects of an accepted request: push, control pulses, lock set,
  // window register write.
  logic side_effect;
  assign side_effect = (fe_fifo_push != '0) || (fe_resume != '0) || (fe_flush != '0) ||
      (fe_clear_flags != '0) || (fe_lock_set != '0) || fe_win_we;

  // Grant wait of the window's port request.
  logic [WaitW-1:0] grant_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_wait_q <= '0;
    end else if (fe_arb_valid && !arb_fe_grant_i) begin
      if (grant_wait_q != '1) begin
        grant_wait_q <= grant_wait_q + WaitW'(1);
      end
    end else begin
      grant_wait_q <= '0;
    end
  end

  // The proof starts in reset.
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  // Environment: STB only inside a bus cycle (Wishbone B4); a grant only for
  // a request, and within the specification's bus bound (port arbiter).
  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
    assume (!wb_stb_i || wb_cyc_i);
    assume (!arb_fe_grant_i || fe_arb_valid);
    assume (!fe_arb_valid || (grant_wait_q < WaitW'(GrantBound - 1)) || arb_fe_grant_i);
  end

  always_comb begin
    if (rst_ni && !start_q) begin
      p_ack_err_exclusive : assert (!(wb_ack_o && wb_err_o));
      p_response_only_for_request : assert (!response || outstanding_q);
      p_response_bounded : assert (!outstanding_q || (wait_q < WaitW'(ResponseBound)));
      p_err_partial_sel : assert (!(response && exp_partial_sel_q) || wb_err_o);
      p_err_unmapped : assert (!(response && exp_unmapped_q) || wb_err_o);
      p_err_locked_window_write : assert (!(response && exp_locked_q) || wb_err_o);
      p_err_push_full : assert (!(response && exp_full_q) || wb_err_o);
      p_ack_register_ok : assert (!(response && exp_register_ok_q) || wb_ack_o);
      p_refused_no_side_effect : assert (!(accept && ref_refused) || !side_effect);
      p_push_not_full : assert ((fe_fifo_push & fifo_fe_full_i) == '0);
    end
  end

endmodule
