// Formal wrapper of iv_scheduler: one context per channel in the sequencer,
// round-robin slices and starts (bounded counters), STATE against the FIFO
// level, against models of the FIFOs and the sequencer; the checker's
// verdicts and the write queue's events are free.
module iv_scheduler_formal
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 3,
    parameter int unsigned NREG = 512,
    parameter int unsigned SLICE = 16
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic         [CHANNELS-1:0] push_i,
    input cmd_t                        push_cmd_i         [CHANNELS],
    input logic         [CHANNELS-1:0] refill_done_i,
    input logic         [CHANNELS-1:0] head_ecc_err_i,
    input chk_verdict_e                chk_verdict_i,
    input err_e                        chk_err_i,
    input logic                        chk_cancel_i,
    input logic                        chk_zero_i,
    input logic                        rpt_now_i,
    input logic         [   StepW-1:0] rpt_next_step_i,
    input logic                        rpt_all_issued_i,
    input logic                        dp_abort_valid_i,
    input logic         [   ChanW-1:0] dp_abort_chan_i,
    input err_e                        dp_abort_code_i,
    input logic                        gs_abort_valid_i,
    input logic         [   ChanW-1:0] gs_abort_chan_i,
    input err_e                        gs_abort_code_i,
    input logic                        wq_retire_valid_i,
    input logic         [   ChanW-1:0] wq_retire_chan_i,
    input logic                        wq_retire_aborted_i,
    input logic                        wq_write_valid_i,
    input logic         [   ChanW-1:0] wq_write_chan_i,
    input logic         [   StepW-1:0] wq_write_inc_i,
    input logic                        wq_flag_valid_i,
    input logic         [   ChanW-1:0] wq_flag_chan_i,
    input logic         [   FlagW-1:0] wq_flags_i,
    input logic         [CHANNELS-1:0] fe_resume_i,
    input logic         [CHANNELS-1:0] fe_flush_i,
    input logic         [CHANNELS-1:0] fe_clear_flags_i,
    input logic                        init_done_i
);

  localparam int unsigned WaitW = 4;
  localparam int unsigned SeqSlots = 2;  // current and preloaded context
  // Fairness of the sequencer model: it reports its oldest context within
  // this many cycles (a slice is at most SLICE steps; taken small here, the
  // bounds below scale with it).
  localparam int unsigned RptBound = 4;
  // No hang: a requesting channel is picked, and offered a slice, within
  // these many cycles.
  localparam int unsigned StartBound = CHANNELS;
  localparam int unsigned SliceBound = CHANNELS * (RptBound + 1) + 1;
  localparam int unsigned CycleW = 6;
  localparam int unsigned LevelW = 4;
  localparam int unsigned FifoDepth = 3;

  // FIFO model: a level and a head per channel; the head is valid while
  // entries are queued and no refill runs.
  logic         [  LevelW-1:0] level_q             [CHANNELS];
  logic         [CHANNELS-1:0] refill_q;
  logic         [CHANNELS-1:0] head_valid;
  cmd_t                        head_q              [CHANNELS];
  logic         [CHANNELS-1:0] fifo_push;
  logic         [CHANNELS-1:0] fifo_pop;
  logic         [CHANNELS-1:0] fifo_flush;

  // Sequencer model: up to two contexts, reported oldest first.
  logic         [   ChanW-1:0] seq_chan_q          [SeqSlots];
  logic         [         1:0] seq_count_q;
  logic                        seq_ready;
  logic                        seq_rpt_valid;
  slice_rpt_t                  seq_rpt;

  logic                        pick_valid;
  logic         [CHANNELS-1:0] pick_onehot;
  logic                        cand_valid;
  logic         [   ChanW-1:0] cand_chan;
  logic                        cand_ecc_unused;
  logic         [CHANNELS-1:0] active;
  logic         [CHANNELS-1:0] reserved_unused;
  logic                        ctx_valid;
  slice_ctx_t                  ctx;
  logic         [CHANNELS-1:0] seq_abort_unused;
  cmd_info_t                   dp_info_unused      [CHANNELS];
  chan_status_t                status_unused       [CHANNELS];
  logic         [CHANNELS-1:0] done_unused;
  logic         [CHANNELS-1:0] error_unused;
  logic         [CHANNELS-1:0] flag_unused;
  logic                        tmr_mismatch_unused;

  iv_scheduler #(
      .CHANNELS(CHANNELS),
      .NREG    (NREG),
      .SLICE   (SLICE)
  ) dut (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .fifo_sched_head_valid_i  (head_valid),
      .fifo_sched_level_i       (level_q),
      .fifo_sched_head_dirty_i  ('0),
      .fifo_sched_head_ecc_err_i(head_ecc_err_i & head_valid),
      .fifo_sched_head_fixed_i  (head_q),
      .sched_fifo_pop_o         (fifo_pop),
      .sched_fifo_flush_o       (fifo_flush),
      .sched_chk_pick_valid_o   (pick_valid),
      .sched_chk_pick_onehot_o  (pick_onehot),
      .sched_chk_valid_o        (cand_valid),
      .sched_chk_chan_o         (cand_chan),
      .sched_chk_ecc_err_o      (cand_ecc_unused),
      .sched_chk_active_o       (active),
      .sched_chk_reserved_o     (reserved_unused),
      .chk_sched_verdict_i      (chk_verdict_i),
      .chk_sched_err_i          (chk_err_i),
      .chk_sched_cancel_i       (chk_cancel_i),
      .chk_sched_zero_i         (chk_zero_i),
      .sched_seq_ctx_valid_o    (ctx_valid),
      .sched_seq_ctx_o          (ctx),
      .seq_sched_ctx_ready_i    (seq_ready),
      .seq_sched_rpt_valid_i    (seq_rpt_valid),
      .seq_sched_rpt_i          (seq_rpt),
      .sched_seq_abort_o        (seq_abort_unused),
      .sched_dp_info_o          (dp_info_unused),
      .dp_sched_abort_valid_i   (dp_abort_valid_i),
      .dp_sched_abort_chan_i    (dp_abort_chan_i),
      .dp_sched_abort_code_i    (dp_abort_code_i),
      .gs_sched_abort_valid_i   (gs_abort_valid_i),
      .gs_sched_abort_chan_i    (gs_abort_chan_i),
      .gs_sched_abort_code_i    (gs_abort_code_i),
      .wq_sched_retire_valid_i  (wq_retire_valid_i),
      .wq_sched_retire_chan_i   (wq_retire_chan_i),
      .wq_sched_retire_aborted_i(wq_retire_aborted_i),
      .wq_sched_write_valid_i   (wq_write_valid_i),
      .wq_sched_write_chan_i    (wq_write_chan_i),
      .wq_sched_write_inc_i     (wq_write_inc_i),
      .wq_sched_flag_valid_i    (wq_flag_valid_i),
      .wq_sched_flag_chan_i     (wq_flag_chan_i),
      .wq_sched_flags_i         (wq_flags_i),
      .fe_sched_push_i          (fifo_push),
      .fe_sched_resume_i        (fe_resume_i),
      .fe_sched_flush_i         (fe_flush_i),
      .fe_sched_clear_flags_i   (fe_clear_flags_i),
      .sched_fe_status_o        (status_unused),
      .sched_fe_done_o          (done_unused),
      .sched_fe_error_o         (error_unused),
      .sched_fe_flag_o          (flag_unused),
      .init_done_i              (init_done_i),
      .tmr_mismatch_o           (tmr_mismatch_unused)
  );

  // FIFO model (iv_cmd_fifo, command store): the front end pushes only into
  // a FIFO that is not full. A push into an empty FIFO, beside the pop of
  // its only entry or in a flush cycle is the head in the next cycle; a pop
  // with entries behind starts a refill that ends after a free number of
  // cycles with the next head (its fields are free: the model takes the
  // push input of that cycle). A flush keeps only its cycle's push; a pop
  // without a valid head or in a flush cycle is ignored.
  logic [CHANNELS-1:0] pop_accept;
  logic [CHANNELS-1:0] head_free;

  always_comb begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      head_valid[chan] = (level_q[chan] != '0) && !refill_q[chan];
      fifo_push[chan] = push_i[chan] && (level_q[chan] != LevelW'(FifoDepth));
      pop_accept[chan] = fifo_pop[chan] && head_valid[chan] && !fifo_flush[chan];
      head_free[chan] = fifo_flush[chan] || (level_q[chan] == '0) ||
          ((level_q[chan] == LevelW'(1)) && pop_accept[chan]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_q <= '0;
      for (int chan = 0; chan < CHANNELS; chan++) begin
        level_q[chan] <= '0;
        head_q[chan]  <= '0;
      end
    end else begin
      for (int chan = 0; chan < CHANNELS; chan++) begin
        if (fifo_flush[chan]) begin
          level_q[chan] <= LevelW'(fifo_push[chan]);
        end else begin
          level_q[chan] <= level_q[chan] + LevelW'(fifo_push[chan]) - LevelW'(pop_accept[chan]);
        end
        if (fifo_flush[chan]) begin
          refill_q[chan] <= 1'b0;
        end else if (pop_accept[chan] && (level_q[chan] > LevelW'(1))) begin
          refill_q[chan] <= 1'b1;
        end else if (refill_done_i[chan]) begin
          refill_q[chan] <= 1'b0;
        end
        if ((head_free[chan] && fifo_push[chan]) || (refill_q[chan] && refill_done_i[chan])) begin
          head_q[chan] <= push_cmd_i[chan];
        end
      end
    end
  end

  // Sequencer model (unit interfaces, iv_access_seq): the preload slot is
  // free while fewer than two contexts are held; exactly one report per
  // accepted context, oldest first, at most one a cycle.
  logic ctx_accept;

  assign seq_ready = (seq_count_q < 2'(SeqSlots));
  assign ctx_accept = ctx_valid && seq_ready;
  assign seq_rpt_valid = rpt_now_i && (seq_count_q != '0);

  always_comb begin
    seq_rpt            = '0;
    seq_rpt.chan       = seq_chan_q[0];
    seq_rpt.next_step  = rpt_next_step_i;
    seq_rpt.all_issued = rpt_all_issued_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_count_q <= '0;
      for (int slot = 0; slot < SeqSlots; slot++) begin
        seq_chan_q[slot] <= '0;
      end
    end else begin
      seq_count_q <= seq_count_q + 2'(ctx_accept) - 2'(seq_rpt_valid);
      if (seq_rpt_valid) begin
        seq_chan_q[0] <= seq_chan_q[1];
        if (ctx_accept) begin
          seq_chan_q[seq_count_q-2'd1] <= ctx.chan;
        end
      end else if (ctx_accept) begin
        seq_chan_q[seq_count_q[0]] <= ctx.chan;
      end
    end
  end

  // Contexts of each channel held by the sequencer model.
  logic [1:0] held[CHANNELS];

  always_comb begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      held[chan] = 2'((seq_count_q >= 2'd1) && (seq_chan_q[0] == ChanW'(chan))) +
          2'((seq_count_q >= 2'd2) && (seq_chan_q[1] == ChanW'(chan)));
    end
  end

  // Round-robin counters: slices (starts) granted to other channels while a
  // channel asks for one without getting it.
  logic [WaitW-1:0] slice_wait_q[CHANNELS];
  logic [WaitW-1:0] start_wait_q[CHANNELS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int chan = 0; chan < CHANNELS; chan++) begin
        slice_wait_q[chan] <= '0;
        start_wait_q[chan] <= '0;
      end
    end else begin
      for (int chan = 0; chan < CHANNELS; chan++) begin
        if (!dut.slice_request[chan] || (ctx_accept && (ctx.chan == ChanW'(chan)))) begin
          slice_wait_q[chan] <= '0;
        end else if (ctx_accept && (slice_wait_q[chan] != '1)) begin
          slice_wait_q[chan] <= slice_wait_q[chan] + WaitW'(1);
        end
        if (!dut.start_request[chan] || pick_onehot[chan]) begin
          start_wait_q[chan] <= '0;
        end else if (pick_valid && (start_wait_q[chan] != '1)) begin
          start_wait_q[chan] <= start_wait_q[chan] + WaitW'(1);
        end
      end
    end
  end

  // Cycles a channel has asked for a start pick (zeroize done) or a slice,
  // and cycles the sequencer model has held its oldest context.
  logic [CycleW-1:0] start_cycles_q[CHANNELS];
  logic [CycleW-1:0] slice_cycles_q[CHANNELS];
  logic [CycleW-1:0] rpt_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_wait_q <= '0;
      for (int chan = 0; chan < CHANNELS; chan++) begin
        start_cycles_q[chan] <= '0;
        slice_cycles_q[chan] <= '0;
      end
    end else begin
      if ((seq_count_q == '0) || seq_rpt_valid) begin
        rpt_wait_q <= '0;
      end else if (rpt_wait_q != '1) begin
        rpt_wait_q <= rpt_wait_q + CycleW'(1);
      end
      for (int chan = 0; chan < CHANNELS; chan++) begin
        if (!dut.start_request[chan] || !init_done_i || pick_onehot[chan]) begin
          start_cycles_q[chan] <= '0;
        end else if (start_cycles_q[chan] != '1) begin
          start_cycles_q[chan] <= start_cycles_q[chan] + CycleW'(1);
        end
        if (!dut.slice_request[chan] || (ctx_accept && (ctx.chan == ChanW'(chan)))) begin
          slice_cycles_q[chan] <= '0;
        end else if (slice_cycles_q[chan] != '1) begin
          slice_cycles_q[chan] <= slice_cycles_q[chan] + CycleW'(1);
        end
      end
    end
  end

  // The proof starts in reset.
  logic start_q = 1'b1;
  logic init_done_q;

  always_ff @(posedge clk_i) begin
    start_q     <= 1'b0;
    init_done_q <= init_done_i;
  end

  // Environment: the two abort sources name different channels when they
  // pulse together (unit interfaces, iv_scheduler); zeroize done stays set
  // (iv_zeroize).
  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
    assume (!(dp_abort_valid_i && gs_abort_valid_i) || (dp_abort_chan_i != gs_abort_chan_i));
    if (rst_ni && !start_q) begin
      assume (!init_done_q || init_done_i);
    end
    // Sequencer fairness (see RptBound).
    assume ((seq_count_q == '0) || (rpt_wait_q < CycleW'(RptBound)) || rpt_now_i);
  end

  logic one_ctx_per_channel;
  logic in_seq_matches;
  logic waiting_iff_queued;
  logic slice_rr;
  logic start_rr;
  logic start_bounded;
  logic slice_bounded;

  always_comb begin
    one_ctx_per_channel = 1'b1;
    in_seq_matches = 1'b1;
    waiting_iff_queued = 1'b1;
    slice_rr = 1'b1;
    start_rr = 1'b1;
    start_bounded = 1'b1;
    slice_bounded = 1'b1;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      one_ctx_per_channel = one_ctx_per_channel && (held[chan] <= 2'd1);
      in_seq_matches = in_seq_matches && (dut.chan_in_seq_q[chan] == (held[chan] != '0));
      // Idle or waiting: WAITING exactly while the FIFO holds entries.
      waiting_iff_queued = waiting_iff_queued &&
          (((dut.chan_state_q[chan] != CH_IDLE) && (dut.chan_state_q[chan] != CH_WAITING)) ||
           ((dut.chan_state_q[chan] == CH_WAITING) == (level_q[chan] != '0)));
      slice_rr = slice_rr && (slice_wait_q[chan] <= WaitW'(CHANNELS - 1));
      start_rr = start_rr && (start_wait_q[chan] <= WaitW'(CHANNELS - 1));
      start_bounded = start_bounded && (start_cycles_q[chan] < CycleW'(StartBound));
      slice_bounded = slice_bounded && (slice_cycles_q[chan] < CycleW'(SliceBound));
    end
  end

  always_comb begin
    if (rst_ni && !start_q) begin
      p_ctx_offer_one_channel : assert (!ctx_valid || (32'(ctx.chan) < CHANNELS));
      p_one_slice_per_channel : assert (one_ctx_per_channel);
      p_offer_not_in_seq : assert (!ctx_valid || (held[ctx.chan] == '0));
      p_in_seq_matches : assert (in_seq_matches);
      p_waiting_iff_queued : assert (waiting_iff_queued);
      p_slice_round_robin : assert (slice_rr);
      p_start_round_robin : assert (start_rr);
      p_no_hang_start_pick : assert (start_bounded);
      p_no_hang_slice_offer : assert (slice_bounded);
    end
  end

endmodule
