// iron-vector top level: Wishbone B4 pipelined slave, eight command channels,
// one SECDED-protected register pool and one SIMD lane datapath.
// Structure only: every unit of the specification's block diagram, wired.
module iron_vector
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8,
    parameter int unsigned NREG = 512,
    parameter int unsigned VLEN = 64,
    parameter int unsigned SLICE = 16,
    parameter int unsigned FIFO_DEPTH = 4,
    parameter int unsigned SCRUB_INTERVAL = 64
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Wishbone B4 pipelined slave
    input  logic                wb_cyc_i,
    input  logic                wb_stb_i,
    input  logic                wb_we_i,
    input  logic [  WbAdrW-1:0] wb_adr_i,
    input  logic [ WbDataW-1:0] wb_dat_i,
    input  logic [  WbSelW-1:0] wb_sel_i,
    output logic [ WbDataW-1:0] wb_dat_o,
    output logic                wb_ack_o,
    output logic                wb_err_o,
    output logic                wb_stall_o,
    // Interrupts
    output logic [CHANNELS-1:0] irq_o,
    output logic                irq_fault_o
);

  // ---------------------------------------------------------------------------
  // Parameter checks: stop elaboration on unsupported values
  // ---------------------------------------------------------------------------
  if (CHANNELS < 1 || CHANNELS > MaxChannels) begin : gen_bad_channels
    $error("iron_vector: CHANNELS must be 1 to 8");
  end
  if (NREG != 256 && NREG != 512 && NREG != 1024) begin : gen_bad_nreg
    $error("iron_vector: NREG must be 256, 512 or 1024");
  end
  if (VLEN != DataW) begin : gen_bad_vlen
    $error("iron_vector: VLEN must be 64 (the SRAM macro width)");
  end
  if (SLICE < 1 || SLICE > 64) begin : gen_bad_slice
    $error("iron_vector: SLICE must be 1 to 64");
  end
  if (FIFO_DEPTH != 2 && FIFO_DEPTH != 4 && FIFO_DEPTH != 8) begin : gen_bad_fifo_depth
    $error("iron_vector: FIFO_DEPTH must be 2, 4 or 8");
  end
  if (SCRUB_INTERVAL < 16 || SCRUB_INTERVAL > 65535) begin : gen_bad_scrub_interval
    $error("iron_vector: SCRUB_INTERVAL must be 16 to 65535");
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic rst_sync_n;

  iv_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  // Front end <-> FIFOs
  logic         [   CHANNELS-1:0] fe_fifo_push;
  cmd_t                           fe_fifo_cmd;
  logic         [   CHANNELS-1:0] fifo_fe_full;
  logic         [            3:0] fifo_fe_level           [CHANNELS];

  // FIFOs <-> scheduler
  logic         [   CHANNELS-1:0] fifo_sched_head_valid;
  cmd_t                           fifo_sched_head         [CHANNELS];
  logic         [   CHANNELS-1:0] fifo_sched_head_ecc_err;
  logic         [   CHANNELS-1:0] sched_fifo_pop;
  logic         [   CHANNELS-1:0] sched_fifo_flush;
  logic         [   CHANNELS-1:0] fifo_tmr_mismatch;
  logic         [   CHANNELS-1:0] fifo_fe_corrected;
  logic         [   CHANNELS-1:0] fifo_sched_head_dirty;
  cmd_t                           fifo_sched_head_fixed   [CHANNELS];
  logic                           store_fe_busy;
  logic                           store_tmr_mismatch;

  // Scheduler <-> group checker
  logic                           sched_chk_pick_valid;
  logic         [   CHANNELS-1:0] sched_chk_pick_onehot;
  logic                           sched_chk_valid;
  logic         [      ChanW-1:0] sched_chk_chan;
  logic                           sched_chk_ecc_err;
  logic         [   CHANNELS-1:0] sched_chk_active;
  logic         [   CHANNELS-1:0] sched_chk_reserved;
  cmd_ranges_t                    sched_chk_ranges        [CHANNELS];
  chk_verdict_e                   chk_sched_verdict;
  err_e                           chk_sched_err;
  logic                           chk_sched_cancel;
  logic                           chk_sched_zero;
  err_e                           dp_sched_abort_code;
  err_e                           gs_sched_abort_code;

  // Front end <-> group checker (windows, locks, pool window lock query)
  logic                           fe_chk_win_we;
  logic         [      ChanW-1:0] fe_chk_win_chan;
  logic                           fe_chk_win_sel;
  logic         [   RegAddrW-1:0] fe_chk_win_base;
  logic         [   RegAddrW-1:0] fe_chk_win_limit;
  logic         [   CHANNELS-1:0] fe_chk_lock_set;
  logic         [   CHANNELS-1:0] chk_fe_lock;
  logic         [   RegAddrW-1:0] chk_fe_rd_base          [CHANNELS];
  logic         [   RegAddrW-1:0] chk_fe_rd_limit         [CHANNELS];
  logic         [   RegAddrW-1:0] chk_fe_wr_base          [CHANNELS];
  logic         [   RegAddrW-1:0] chk_fe_wr_limit         [CHANNELS];
  logic         [   RegAddrW-1:0] fe_chk_query_addr;
  logic                           chk_fe_query_hit;

  // Scheduler <-> sequencer, datapath, write queue, front end
  logic                           sched_seq_ctx_valid;
  slice_ctx_t                     sched_seq_ctx;
  logic                           seq_sched_ctx_ready;
  logic                           seq_sched_rpt_valid;
  slice_rpt_t                     seq_sched_rpt;
  logic         [   CHANNELS-1:0] sched_seq_abort;
  logic         [MaxChannels-1:0] sched_seq_abort_all;
  cmd_info_t                      sched_dp_info           [CHANNELS];
  logic                           dp_sched_abort_valid;
  logic         [      ChanW-1:0] dp_sched_abort_chan;
  // Protected data store events for the global page counters.
  logic                           dp_fe_acc_corr;
  logic                           dp_fe_acc_uncorr;
  logic                           gs_fe_parity_err;
  logic                           wq_sched_retire_valid;
  logic         [      ChanW-1:0] wq_sched_retire_chan;
  logic                           wq_sched_retire_aborted;
  logic                           wq_sched_write_valid;
  logic         [      ChanW-1:0] wq_sched_write_chan;
  logic         [   CHANNELS-1:0] fe_sched_resume;
  logic         [   CHANNELS-1:0] fe_sched_flush;
  logic         [   CHANNELS-1:0] fe_sched_clear_flags;
  chan_status_t                   sched_fe_status         [CHANNELS];
  logic         [   CHANNELS-1:0] sched_fe_done;
  logic         [   CHANNELS-1:0] sched_fe_error;
  logic         [   CHANNELS-1:0] sched_fe_flag;

  // Datapath -> write queue, write queue -> sequencer
  logic                           dp_wq_valid;
  wq_entry_t                      dp_wq_entry;
  logic                           wq_seq_credit;
  logic                           seq_obs_valid;
  logic         [      ChanW-1:0] seq_obs_chan;

  // Sequencer <-> gather/scatter unit, unit -> write queue and scheduler
  logic                           seq_gs_start;
  logic         [      ChanW-1:0] seq_gs_chan;
  logic         [      StepW-1:0] seq_gs_next_step;
  logic                           seq_gs_run;
  logic                           seq_gs_pre_live;
  logic                           seq_gs_credit_avail;
  logic                           gs_seq_credit_take;
  logic                           gs_seq_done;
  logic         [      StepW-1:0] gs_seq_next_step;
  logic                           gs_seq_all_issued;
  logic                           gs_wq_valid;
  wq_entry_t                      gs_wq_entry;
  logic                           wq_gs_ready;
  logic                           gs_sched_abort_valid;
  logic         [      ChanW-1:0] gs_sched_abort_chan;
  logic         [      StepW-1:0] wq_sched_write_inc;
  logic                           wq_sched_flag_valid;
  logic         [      ChanW-1:0] wq_sched_flag_chan;
  logic         [      FlagW-1:0] wq_sched_flags;
  logic                           gs_tmr_mismatch;

  // Pool port: requesters in src_e order, arbiter, pool
  logic         [     NumSrc-1:0] src_arb_valid;
  pool_req_t                      src_arb_req             [  NumSrc];
  logic         [     NumSrc-1:0] arb_src_grant;
  pool_grant_t                    arb_pool_grant;
  pool_rsp_t                      pool_rsp;
  logic                           pool_dp_valid_dec;
  src_e                           pool_dp_src_dec;
  cmd_tag_t                       pool_dp_tag_dec;
  logic                           init_done;

  // Global page sources
  logic                           fe_scrub_enable;
  logic         [   RegAddrW-1:0] scrub_fe_addr;
  logic         [           31:0] scrub_fe_sweeps;
  logic         [           31:0] scrub_fe_uncorr_count;
  logic         [   RegAddrW-1:0] scrub_fe_last_addr;
  logic         [     CheckW-1:0] scrub_fe_last_syndrome;
  logic                           scrub_due;
  logic                           fix_fe_writeback;
  logic                           fix_fe_drop;
  logic                           sched_tmr_mismatch;
  logic                           chk_tmr_mismatch;
  logic                           dp_tmr_mismatch;
  logic                           seq_tmr_mismatch;
  logic                           wq_tmr_mismatch;
  logic                           tmr_fe_mismatch;

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------
  iv_frontend #(
      .CHANNELS      (CHANNELS),
      .NREG          (NREG),
      .SLICE         (SLICE),
      .FIFO_DEPTH    (FIFO_DEPTH),
      .SCRUB_INTERVAL(SCRUB_INTERVAL)
  ) u_frontend (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_sync_n),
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
      .fe_fifo_cmd_o           (fe_fifo_cmd),
      .fifo_fe_full_i          (fifo_fe_full),
      .fifo_fe_level_i         (fifo_fe_level),
      .fifo_fe_corrected_i     (fifo_fe_corrected),
      .fe_sched_resume_o       (fe_sched_resume),
      .fe_sched_flush_o        (fe_sched_flush),
      .fe_sched_clear_flags_o  (fe_sched_clear_flags),
      .sched_fe_status_i       (sched_fe_status),
      .sched_fe_done_i         (sched_fe_done),
      .sched_fe_error_i        (sched_fe_error),
      .sched_fe_flag_i         (sched_fe_flag),
      .fe_chk_win_we_o         (fe_chk_win_we),
      .fe_chk_win_chan_o       (fe_chk_win_chan),
      .fe_chk_win_sel_o        (fe_chk_win_sel),
      .fe_chk_win_base_o       (fe_chk_win_base),
      .fe_chk_win_limit_o      (fe_chk_win_limit),
      .fe_chk_lock_set_o       (fe_chk_lock_set),
      .chk_fe_lock_i           (chk_fe_lock),
      .chk_fe_rd_base_i        (chk_fe_rd_base),
      .chk_fe_rd_limit_i       (chk_fe_rd_limit),
      .chk_fe_wr_base_i        (chk_fe_wr_base),
      .chk_fe_wr_limit_i       (chk_fe_wr_limit),
      .fe_chk_query_addr_o     (fe_chk_query_addr),
      .chk_fe_query_hit_i      (chk_fe_query_hit),
      .fe_arb_valid_o          (src_arb_valid[SRC_BUS]),
      .fe_arb_req_o            (src_arb_req[SRC_BUS]),
      .arb_fe_grant_i          (arb_src_grant[SRC_BUS]),
      .pool_fe_rsp_i           (pool_rsp),
      .fe_scrub_enable_o       (fe_scrub_enable),
      .scrub_fe_addr_i         (scrub_fe_addr),
      .scrub_fe_sweeps_i       (scrub_fe_sweeps),
      .scrub_fe_uncorr_count_i (scrub_fe_uncorr_count),
      .scrub_fe_last_addr_i    (scrub_fe_last_addr),
      .scrub_fe_last_syndrome_i(scrub_fe_last_syndrome),
      .fix_fe_writeback_i      (fix_fe_writeback),
      .fix_fe_drop_i           (fix_fe_drop),
      .tmr_fe_mismatch_i       (tmr_fe_mismatch),
      .init_done_i             (init_done),
      .gs_fe_parity_err_i      (gs_fe_parity_err),
      .dp_fe_acc_corr_i        (dp_fe_acc_corr),
      .dp_fe_acc_uncorr_i      (dp_fe_acc_uncorr),
      .store_fe_busy_i         (store_fe_busy),
      .irq_o                   (irq_o),
      .irq_fault_o             (irq_fault_o)
  );

  // ---------------------------------------------------------------------------
  // Command FIFOs, one per channel, and the command store behind their heads
  // ---------------------------------------------------------------------------
  localparam int unsigned StoreSlotW = $clog2(FIFO_DEPTH);

  logic [     CodeW-1:0] store_fifo_push_lo;
  logic [     CodeW-1:0] store_fifo_push_hi;
  logic [  CHANNELS-1:0] fifo_store_push;
  logic [StoreSlotW-1:0] fifo_store_wr_slot           [CHANNELS];
  logic [  CHANNELS-1:0] fifo_store_rd_req;
  logic [  CHANNELS-1:0] fifo_store_rd_hi;
  logic [StoreSlotW-1:0] fifo_store_rd_slot           [CHANNELS];
  logic [  CHANNELS-1:0] store_fifo_rd_grant;
  logic [  CHANNELS-1:0] store_fifo_rsp_valid;
  logic                  store_fifo_rsp_hi;
  logic [     CodeW-1:0] store_fifo_rsp_codeword;
  logic                  store_fifo_rsp_corrected;
  logic                  store_fifo_rsp_uncorrectable;

  iv_cmd_store #(
      .CHANNELS  (CHANNELS),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_cmd_store (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_sync_n),
      .fe_fifo_push_i                (fe_fifo_push),
      .fe_fifo_cmd_i                 (fe_fifo_cmd),
      .store_fifo_push_lo_o          (store_fifo_push_lo),
      .store_fifo_push_hi_o          (store_fifo_push_hi),
      .store_fe_busy_o               (store_fe_busy),
      .fifo_store_push_i             (fifo_store_push),
      .fifo_store_wr_slot_i          (fifo_store_wr_slot),
      .fifo_store_rd_req_i           (fifo_store_rd_req),
      .fifo_store_rd_hi_i            (fifo_store_rd_hi),
      .fifo_store_rd_slot_i          (fifo_store_rd_slot),
      .store_fifo_rd_grant_o         (store_fifo_rd_grant),
      .store_fifo_rsp_valid_o        (store_fifo_rsp_valid),
      .store_fifo_rsp_hi_o           (store_fifo_rsp_hi),
      .store_fifo_rsp_codeword_o     (store_fifo_rsp_codeword),
      .store_fifo_rsp_corrected_o    (store_fifo_rsp_corrected),
      .store_fifo_rsp_uncorrectable_o(store_fifo_rsp_uncorrectable),
      .tmr_mismatch_o                (store_tmr_mismatch)
  );

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : gen_chan
    iv_cmd_fifo #(
        .FIFO_DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .clk_i                         (clk_i),
        .rst_ni                        (rst_sync_n),
        .fe_fifo_push_i                (fe_fifo_push[chan]),
        .fifo_fe_full_o                (fifo_fe_full[chan]),
        .fifo_fe_level_o               (fifo_fe_level[chan]),
        .fifo_fe_corrected_o           (fifo_fe_corrected[chan]),
        .fifo_sched_head_valid_o       (fifo_sched_head_valid[chan]),
        .fifo_sched_head_o             (fifo_sched_head[chan]),
        .fifo_sched_head_dirty_o       (fifo_sched_head_dirty[chan]),
        .fifo_sched_head_ecc_err_o     (fifo_sched_head_ecc_err[chan]),
        .fifo_sched_head_fixed_o       (fifo_sched_head_fixed[chan]),
        .sched_fifo_pop_i              (sched_fifo_pop[chan]),
        .sched_fifo_flush_i            (sched_fifo_flush[chan]),
        .store_fifo_push_lo_i          (store_fifo_push_lo),
        .store_fifo_push_hi_i          (store_fifo_push_hi),
        .store_fe_busy_i               (store_fe_busy),
        .fifo_store_push_o             (fifo_store_push[chan]),
        .fifo_store_wr_slot_o          (fifo_store_wr_slot[chan]),
        .fifo_store_rd_req_o           (fifo_store_rd_req[chan]),
        .fifo_store_rd_hi_o            (fifo_store_rd_hi[chan]),
        .fifo_store_rd_slot_o          (fifo_store_rd_slot[chan]),
        .store_fifo_rd_grant_i         (store_fifo_rd_grant[chan]),
        .store_fifo_rsp_valid_i        (store_fifo_rsp_valid[chan]),
        .store_fifo_rsp_hi_i           (store_fifo_rsp_hi),
        .store_fifo_rsp_codeword_i     (store_fifo_rsp_codeword),
        .store_fifo_rsp_corrected_i    (store_fifo_rsp_corrected),
        .store_fifo_rsp_uncorrectable_i(store_fifo_rsp_uncorrectable),
        .tmr_mismatch_o                (fifo_tmr_mismatch[chan])
    );
  end

  // ---------------------------------------------------------------------------
  // Scheduler and group checker
  // ---------------------------------------------------------------------------
  iv_scheduler #(
      .CHANNELS(CHANNELS),
      .NREG    (NREG),
      .SLICE   (SLICE)
  ) u_scheduler (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_sync_n),
      .fifo_sched_head_valid_i  (fifo_sched_head_valid),
      .fifo_sched_level_i       (fifo_fe_level),
      .fifo_sched_head_dirty_i  (fifo_sched_head_dirty),
      .fifo_sched_head_ecc_err_i(fifo_sched_head_ecc_err),
      .fifo_sched_head_fixed_i  (fifo_sched_head_fixed),
      .sched_fifo_pop_o         (sched_fifo_pop),
      .sched_fifo_flush_o       (sched_fifo_flush),
      .sched_chk_pick_valid_o   (sched_chk_pick_valid),
      .sched_chk_pick_onehot_o  (sched_chk_pick_onehot),
      .sched_chk_valid_o        (sched_chk_valid),
      .sched_chk_chan_o         (sched_chk_chan),
      .sched_chk_ecc_err_o      (sched_chk_ecc_err),
      .sched_chk_active_o       (sched_chk_active),
      .sched_chk_reserved_o     (sched_chk_reserved),
      .chk_sched_verdict_i      (chk_sched_verdict),
      .chk_sched_err_i          (chk_sched_err),
      .chk_sched_cancel_i       (chk_sched_cancel),
      .chk_sched_zero_i         (chk_sched_zero),
      .sched_seq_ctx_valid_o    (sched_seq_ctx_valid),
      .sched_seq_ctx_o          (sched_seq_ctx),
      .seq_sched_ctx_ready_i    (seq_sched_ctx_ready),
      .seq_sched_rpt_valid_i    (seq_sched_rpt_valid),
      .seq_sched_rpt_i          (seq_sched_rpt),
      .sched_seq_abort_o        (sched_seq_abort),
      .sched_dp_info_o          (sched_dp_info),
      .dp_sched_abort_valid_i   (dp_sched_abort_valid),
      .dp_sched_abort_chan_i    (dp_sched_abort_chan),
      .dp_sched_abort_code_i    (dp_sched_abort_code),
      .gs_sched_abort_valid_i   (gs_sched_abort_valid),
      .gs_sched_abort_chan_i    (gs_sched_abort_chan),
      .gs_sched_abort_code_i    (gs_sched_abort_code),
      .wq_sched_retire_valid_i  (wq_sched_retire_valid),
      .wq_sched_retire_chan_i   (wq_sched_retire_chan),
      .wq_sched_retire_aborted_i(wq_sched_retire_aborted),
      .wq_sched_write_valid_i   (wq_sched_write_valid),
      .wq_sched_write_chan_i    (wq_sched_write_chan),
      .wq_sched_write_inc_i     (wq_sched_write_inc),
      .wq_sched_flag_valid_i    (wq_sched_flag_valid),
      .wq_sched_flag_chan_i     (wq_sched_flag_chan),
      .wq_sched_flags_i         (wq_sched_flags),
      .fe_sched_push_i          (fe_fifo_push),
      .fe_sched_resume_i        (fe_sched_resume),
      .fe_sched_flush_i         (fe_sched_flush),
      .fe_sched_clear_flags_i   (fe_sched_clear_flags),
      .sched_fe_status_o        (sched_fe_status),
      .sched_fe_done_o          (sched_fe_done),
      .sched_fe_error_o         (sched_fe_error),
      .sched_fe_flag_o          (sched_fe_flag),
      .init_done_i              (init_done),
      .tmr_mismatch_o           (sched_tmr_mismatch)
  );

  iv_group_checker #(
      .CHANNELS(CHANNELS),
      .NREG    (NREG)
  ) u_checker (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_sync_n),
      .fifo_chk_head_i        (fifo_sched_head),
      .fifo_chk_head_dirty_i  (fifo_sched_head_dirty),
      .sched_chk_pick_valid_i (sched_chk_pick_valid),
      .sched_chk_pick_onehot_i(sched_chk_pick_onehot),
      .sched_chk_valid_i      (sched_chk_valid),
      .sched_chk_chan_i       (sched_chk_chan),
      .sched_chk_ecc_err_i    (sched_chk_ecc_err),
      .sched_chk_active_i     (sched_chk_active),
      .sched_chk_reserved_i   (sched_chk_reserved),
      .chk_sched_verdict_o    (chk_sched_verdict),
      .chk_sched_err_o        (chk_sched_err),
      .chk_sched_cancel_o     (chk_sched_cancel),
      .chk_sched_zero_o       (chk_sched_zero),
      .chk_obs_ranges_o       (sched_chk_ranges),
      .fe_chk_win_we_i        (fe_chk_win_we),
      .fe_chk_win_chan_i      (fe_chk_win_chan),
      .fe_chk_win_sel_i       (fe_chk_win_sel),
      .fe_chk_win_base_i      (fe_chk_win_base),
      .fe_chk_win_limit_i     (fe_chk_win_limit),
      .fe_chk_lock_set_i      (fe_chk_lock_set),
      .chk_fe_lock_o          (chk_fe_lock),
      .chk_fe_rd_base_o       (chk_fe_rd_base),
      .chk_fe_rd_limit_o      (chk_fe_rd_limit),
      .chk_fe_wr_base_o       (chk_fe_wr_base),
      .chk_fe_wr_limit_o      (chk_fe_wr_limit),
      .fe_chk_query_addr_i    (fe_chk_query_addr),
      .chk_fe_query_hit_o     (chk_fe_query_hit),
      .tmr_mismatch_o         (chk_tmr_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Access sequencer, lane datapath, write queue
  // ---------------------------------------------------------------------------
  // The sequencer is sized for the largest channel count; unused abort bits are
  // constant zero because those channels do not exist.
  always_comb begin
    sched_seq_abort_all = '0;
    sched_seq_abort_all[CHANNELS-1:0] = sched_seq_abort;
  end

  iv_access_seq #(
      .SLICE(SLICE)
  ) u_seq (
      .clk_i                (clk_i),
      .rst_ni               (rst_sync_n),
      .sched_seq_ctx_valid_i(sched_seq_ctx_valid),
      .sched_seq_ctx_i      (sched_seq_ctx),
      .seq_sched_ctx_ready_o(seq_sched_ctx_ready),
      .seq_sched_rpt_valid_o(seq_sched_rpt_valid),
      .seq_sched_rpt_o      (seq_sched_rpt),
      .sched_seq_abort_i    (sched_seq_abort_all),
      .seq_arb_valid_o      (src_arb_valid[SRC_CMD]),
      .seq_arb_req_o        (src_arb_req[SRC_CMD]),
      .arb_seq_grant_i      (arb_src_grant[SRC_CMD]),
      .wq_seq_credit_i      (wq_seq_credit),
      .seq_gs_start_o       (seq_gs_start),
      .seq_gs_chan_o        (seq_gs_chan),
      .seq_gs_next_step_o   (seq_gs_next_step),
      .seq_gs_run_o         (seq_gs_run),
      .seq_gs_pre_live_o    (seq_gs_pre_live),
      .seq_gs_credit_avail_o(seq_gs_credit_avail),
      .gs_seq_credit_take_i (gs_seq_credit_take),
      .gs_seq_done_i        (gs_seq_done),
      .gs_seq_next_step_i   (gs_seq_next_step),
      .gs_seq_all_issued_i  (gs_seq_all_issued),
      .seq_obs_valid_o      (seq_obs_valid),
      .seq_obs_chan_o       (seq_obs_chan),
      .tmr_mismatch_o       (seq_tmr_mismatch)
  );

  iv_lane_dp #(
      .CHANNELS(CHANNELS)
  ) u_dp (
      .clk_i                 (clk_i),
      .rst_ni                (rst_sync_n),
      .pool_dp_rsp_i         (pool_rsp),
      .pool_dp_valid_dec_i   (pool_dp_valid_dec),
      .pool_dp_src_dec_i     (pool_dp_src_dec),
      .pool_dp_tag_dec_i     (pool_dp_tag_dec),
      .sched_dp_info_i       (sched_dp_info),
      .dp_wq_valid_o         (dp_wq_valid),
      .dp_wq_entry_o         (dp_wq_entry),
      .dp_sched_abort_valid_o(dp_sched_abort_valid),
      .dp_sched_abort_chan_o (dp_sched_abort_chan),
      .dp_sched_abort_code_o (dp_sched_abort_code),
      .dp_fe_acc_corr_o      (dp_fe_acc_corr),
      .dp_fe_acc_uncorr_o    (dp_fe_acc_uncorr),
      .tmr_mismatch_o        (dp_tmr_mismatch)
  );

  iv_write_queue u_wq (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_sync_n),
      .dp_wq_valid_i            (dp_wq_valid),
      .dp_wq_entry_i            (dp_wq_entry),
      .gs_wq_valid_i            (gs_wq_valid),
      .gs_wq_entry_i            (gs_wq_entry),
      .wq_gs_ready_o            (wq_gs_ready),
      .wq_arb_valid_o           (src_arb_valid[SRC_WQ]),
      .wq_arb_req_o             (src_arb_req[SRC_WQ]),
      .arb_wq_grant_i           (arb_src_grant[SRC_WQ]),
      .wq_seq_credit_o          (wq_seq_credit),
      .wq_sched_retire_valid_o  (wq_sched_retire_valid),
      .wq_sched_retire_chan_o   (wq_sched_retire_chan),
      .wq_sched_retire_aborted_o(wq_sched_retire_aborted),
      .wq_sched_write_valid_o   (wq_sched_write_valid),
      .wq_sched_write_chan_o    (wq_sched_write_chan),
      .wq_sched_write_inc_o     (wq_sched_write_inc),
      .wq_sched_flag_valid_o    (wq_sched_flag_valid),
      .wq_sched_flag_chan_o     (wq_sched_flag_chan),
      .wq_sched_flags_o         (wq_sched_flags),
      .tmr_mismatch_o           (wq_tmr_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Pool port requesters: zeroize, fix queue, scrubber
  // ---------------------------------------------------------------------------
  iv_zeroize #(
      .NREG(NREG)
  ) u_zeroize (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .zero_arb_valid_o(src_arb_valid[SRC_INIT]),
      .zero_arb_req_o  (src_arb_req[SRC_INIT]),
      .arb_zero_grant_i(arb_src_grant[SRC_INIT]),
      .init_done_o     (init_done)
  );

  iv_fix_queue u_fix_queue (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .pool_fix_rsp_i    (pool_rsp),
      .arb_fix_grant_i   (arb_pool_grant),
      .fix_arb_valid_o   (src_arb_valid[SRC_FIX]),
      .fix_arb_req_o     (src_arb_req[SRC_FIX]),
      .fix_fe_writeback_o(fix_fe_writeback),
      .fix_fe_drop_o     (fix_fe_drop)
  );

  iv_scrubber #(
      .NREG          (NREG),
      .SCRUB_INTERVAL(SCRUB_INTERVAL)
  ) u_scrubber (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_sync_n),
      .fe_scrub_enable_i       (fe_scrub_enable),
      .init_done_i             (init_done),
      .scrub_arb_valid_o       (src_arb_valid[SRC_SCRUB]),
      .scrub_arb_req_o         (src_arb_req[SRC_SCRUB]),
      .arb_scrub_grant_i       (arb_src_grant[SRC_SCRUB]),
      .pool_scrub_rsp_i        (pool_rsp),
      .scrub_fe_addr_o         (scrub_fe_addr),
      .scrub_fe_sweeps_o       (scrub_fe_sweeps),
      .scrub_fe_uncorr_count_o (scrub_fe_uncorr_count),
      .scrub_fe_last_addr_o    (scrub_fe_last_addr),
      .scrub_fe_last_syndrome_o(scrub_fe_last_syndrome),
      .scrub_due_o             (scrub_due)
  );

  // ---------------------------------------------------------------------------
  // Port arbiter and pool
  // ---------------------------------------------------------------------------
  iv_port_arb u_port_arb (
      .init_done_i     (init_done),
      .src_arb_valid_i (src_arb_valid),
      .src_arb_req_i   (src_arb_req),
      .arb_src_grant_o (arb_src_grant),
      .arb_pool_grant_o(arb_pool_grant)
  );

  iv_pool #(
      .NREG(NREG)
  ) u_pool (
      .clk_i              (clk_i),
      .rst_ni             (rst_sync_n),
      .arb_pool_grant_i   (arb_pool_grant),
      .pool_rsp_o         (pool_rsp),
      .pool_dp_valid_dec_o(pool_dp_valid_dec),
      .pool_dp_src_dec_o  (pool_dp_src_dec),
      .pool_dp_tag_dec_o  (pool_dp_tag_dec)
  );

  // ---------------------------------------------------------------------------
  // Gather/scatter unit: runs the slices the sequencer hands over
  // ---------------------------------------------------------------------------
  iv_gs_unit #(
      .CHANNELS(CHANNELS),
      .NREG    (NREG),
      .SLICE   (SLICE)
  ) u_gs (
      .clk_i                 (clk_i),
      .rst_ni                (rst_sync_n),
      .seq_gs_start_i        (seq_gs_start),
      .seq_gs_chan_i         (seq_gs_chan),
      .seq_gs_next_step_i    (seq_gs_next_step),
      .seq_gs_run_i          (seq_gs_run),
      .seq_gs_pre_live_i     (seq_gs_pre_live),
      .seq_gs_credit_avail_i (seq_gs_credit_avail),
      .gs_seq_credit_take_o  (gs_seq_credit_take),
      .fe_gs_win_req_i       (src_arb_valid[SRC_BUS]),
      .gs_seq_done_o         (gs_seq_done),
      .gs_seq_next_step_o    (gs_seq_next_step),
      .gs_seq_all_issued_o   (gs_seq_all_issued),
      .sched_gs_info_i       (sched_dp_info),
      .sched_gs_abort_i      (sched_seq_abort_all),
      .gs_arb_valid_o        (src_arb_valid[SRC_GS]),
      .gs_arb_req_o          (src_arb_req[SRC_GS]),
      .arb_gs_grant_i        (arb_src_grant[SRC_GS]),
      .pool_gs_rsp_i         (pool_rsp),
      .gs_wq_valid_o         (gs_wq_valid),
      .gs_wq_entry_o         (gs_wq_entry),
      .wq_gs_ready_i         (wq_gs_ready),
      .gs_sched_abort_valid_o(gs_sched_abort_valid),
      .gs_sched_abort_chan_o (gs_sched_abort_chan),
      .gs_sched_abort_code_o (gs_sched_abort_code),
      .gs_fe_parity_err_o    (gs_fe_parity_err),
      .tmr_mismatch_o        (gs_tmr_mismatch)
  );

  // Any voter disagreement anywhere is one event for the global counter.
  assign tmr_fe_mismatch = (|fifo_tmr_mismatch) | store_tmr_mismatch | sched_tmr_mismatch | chk_tmr_mismatch |
      dp_tmr_mismatch | seq_tmr_mismatch | wq_tmr_mismatch | gs_tmr_mismatch;

endmodule
