// Formal wrapper of iv_group_checker: a command starts only clear of every
// other channel's unfinished ranges and of older reservations, and the active
// commands, all started through it, never conflict with one another (on the
// checker's decoded ranges).
module iv_group_checker_formal
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 3,
    parameter int unsigned NREG = 512
) (
    input logic                clk_i,
    input logic                rst_ni,
    // A new head for each channel whose head may change (not active, not
    // reserved, not picked or under check)
    input cmd_t                new_head_i    [CHANNELS],
    input logic [CHANNELS-1:0] head_dirty_i,
    input logic [CHANNELS-1:0] pick_onehot_i,
    input logic                cand_ecc_err_i,
    // Reservations the scheduler reports as older than the candidate's
    input logic [CHANNELS-1:0] older_i,
    // A reservation dropped (its channel flushed or halted)
    input logic [CHANNELS-1:0] drop_i,
    input logic [CHANNELS-1:0] retire_i,
    input logic                win_we_i,
    input logic [   ChanW-1:0] win_chan_i,
    input logic                win_sel_i,
    input logic [RegAddrW-1:0] win_base_i,
    input logic [RegAddrW-1:0] win_limit_i,
    input logic [CHANNELS-1:0] lock_set_i,
    input logic [RegAddrW-1:0] query_addr_i
);

  // ---------------------------------------------------------------------------
  // Scheduler model: heads, pick, candidate, active set
  // ---------------------------------------------------------------------------
  cmd_t                heads_q      [CHANNELS];
  logic [CHANNELS-1:0] active_q;
  logic [CHANNELS-1:0] pick;
  logic                pick_valid;
  logic                cand_valid_q;
  logic [   ChanW-1:0] cand_chan_q;
  logic [   ChanW-1:0] pick_chan;

  // The scheduler picks one channel whose head has not started.
  assign pick = pick_onehot_i & ~active_q;
  assign pick_valid = (pick != '0);

  always_comb begin
    pick_chan = '0;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (pick[chan]) begin
        pick_chan = ChanW'(chan);
      end
    end
  end

  chk_verdict_e                verdict;
  err_e                        err_unused;
  logic                        cancel;
  logic                        zero_unused;
  cmd_ranges_t                 obs_ranges          [CHANNELS];
  logic         [CHANNELS-1:0] lock_unused;
  logic         [RegAddrW-1:0] rd_base_unused      [CHANNELS];
  logic         [RegAddrW-1:0] rd_limit_unused     [CHANNELS];
  logic         [RegAddrW-1:0] wr_base_unused      [CHANNELS];
  logic         [RegAddrW-1:0] wr_limit_unused     [CHANNELS];
  logic                        query_hit_unused;
  logic                        tmr_mismatch_unused;
  logic                        started;
  logic                        waited;
  logic         [CHANNELS-1:0] reserved_q;
  logic         [CHANNELS-1:0] reserved_i;

  iv_group_checker #(
      .CHANNELS(CHANNELS),
      .NREG    (NREG)
  ) dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .fifo_chk_head_i        (heads_q),
      .fifo_chk_head_dirty_i  (head_dirty_i),
      .sched_chk_pick_valid_i (pick_valid),
      .sched_chk_pick_onehot_i(pick),
      .sched_chk_valid_i      (cand_valid_q),
      .sched_chk_chan_i       (cand_chan_q),
      .sched_chk_ecc_err_i    (cand_ecc_err_i),
      .sched_chk_active_i     (active_q),
      .sched_chk_reserved_i   (reserved_i),
      .chk_sched_verdict_o    (verdict),
      .chk_sched_err_o        (err_unused),
      .chk_sched_cancel_o     (cancel),
      .chk_sched_zero_o       (zero_unused),
      .chk_obs_ranges_o       (obs_ranges),
      .fe_chk_win_we_i        (win_we_i),
      .fe_chk_win_chan_i      (win_chan_i),
      .fe_chk_win_sel_i       (win_sel_i),
      .fe_chk_win_base_i      (win_base_i),
      .fe_chk_win_limit_i     (win_limit_i),
      .fe_chk_lock_set_i      (lock_set_i),
      .chk_fe_lock_o          (lock_unused),
      .chk_fe_rd_base_o       (rd_base_unused),
      .chk_fe_rd_limit_o      (rd_limit_unused),
      .chk_fe_wr_base_o       (wr_base_unused),
      .chk_fe_wr_limit_o      (wr_limit_unused),
      .fe_chk_query_addr_i    (query_addr_i),
      .chk_fe_query_hit_o     (query_hit_unused),
      .tmr_mismatch_o         (tmr_mismatch_unused)
  );

  assign started = cand_valid_q && (verdict == CHK_START) && !cancel;
  assign waited = cand_valid_q && (verdict == CHK_WAIT) && !cancel;

  // Reservations (iv_scheduler): the first WAIT verdict of a candidate
  // reserves its head's ranges until it starts or its channel drops it; the
  // checker sees those the scheduler reports as older than the candidate.
  assign reserved_i = reserved_q & older_i;

  // A head changes only on a channel with nothing of it in flight: not
  // active, not reserved, not picked this cycle and not under check (the
  // FIFO head stays until its command retires or is flushed).
  logic [CHANNELS-1:0] head_frozen;

  always_comb begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      head_frozen[chan] = active_q[chan] || reserved_q[chan] || pick[chan] ||
          (cand_valid_q && (cand_chan_q == ChanW'(chan)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= '0;
      reserved_q   <= '0;
      cand_valid_q <= 1'b0;
      cand_chan_q  <= '0;
      for (int chan = 0; chan < CHANNELS; chan++) begin
        heads_q[chan] <= '0;
      end
    end else begin
      cand_valid_q <= pick_valid;
      cand_chan_q  <= pick_chan;
      for (int chan = 0; chan < CHANNELS; chan++) begin
        if (!head_frozen[chan]) begin
          heads_q[chan] <= new_head_i[chan];
        end
        if (started && (cand_chan_q == ChanW'(chan))) begin
          active_q[chan] <= 1'b1;
        end else if (retire_i[chan]) begin
          active_q[chan] <= 1'b0;
        end
        if (waited && (cand_chan_q == ChanW'(chan))) begin
          reserved_q[chan] <= 1'b1;
        end else if (drop_i[chan] || (started && (cand_chan_q == ChanW'(chan)))) begin
          reserved_q[chan] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties on the ranges as the checker decodes them (the decode itself
  // is proved against the specification's table in iv_group_checker_decode)
  // ---------------------------------------------------------------------------
  function automatic logic range_overlap(range_t range_a, range_t range_b);
    return range_a.valid && range_b.valid && (range_a.head <= range_b.tail) &&
        (range_b.head <= range_a.tail);
  endfunction

  function automatic logic reads_other_vd(cmd_ranges_t ranges_a, cmd_ranges_t ranges_b);
    return range_overlap(ranges_a.vs1, ranges_b.vd) || range_overlap(ranges_a.vs2, ranges_b.vd);
  endfunction

  function automatic logic writes_other(cmd_ranges_t ranges_a, cmd_ranges_t ranges_b);
    return range_overlap(ranges_a.vd, ranges_b.vd) || range_overlap(ranges_a.vd, ranges_b.vs1) ||
        range_overlap(ranges_a.vd, ranges_b.vs2);
  endfunction

  // The candidate's registered ranges, and the ranges each started command
  // was checked with.
  cmd_ranges_t cand_ranges;
  cmd_ranges_t started_ranges_q[CHANNELS];

  assign cand_ranges = dut.cand_ranges;

  always_ff @(posedge clk_i) begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (started && (cand_chan_q == ChanW'(chan))) begin
        started_ranges_q[chan] <= cand_ranges;
      end
    end
  end

  logic start_sources_clear;
  logic start_dest_clear;
  logic start_clear_of_reserved;
  logic active_disjoint;
  logic active_ranges_held;

  always_comb begin
    start_sources_clear = 1'b1;
    start_dest_clear = 1'b1;
    start_clear_of_reserved = 1'b1;
    active_disjoint = 1'b1;
    active_ranges_held = 1'b1;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (active_q[chan] && (cand_chan_q != ChanW'(chan))) begin
        start_sources_clear = start_sources_clear && !reads_other_vd(cand_ranges, obs_ranges[chan]);
        start_dest_clear = start_dest_clear && !writes_other(cand_ranges, obs_ranges[chan]);
      end
      if (reserved_i[chan] && (cand_chan_q != ChanW'(chan))) begin
        start_clear_of_reserved = start_clear_of_reserved && !reads_other_vd(
            cand_ranges, obs_ranges[chan]) && !writes_other(cand_ranges, obs_ranges[chan]);
      end
      // A running command's ranges are the ones it was checked with.
      if (active_q[chan]) begin
        active_ranges_held = active_ranges_held && (obs_ranges[chan] == started_ranges_q[chan]);
      end
      for (int other = 0; other < CHANNELS; other++) begin
        if ((other != chan) && active_q[chan] && active_q[other]) begin
          active_disjoint = active_disjoint &&
              !reads_other_vd(started_ranges_q[chan], started_ranges_q[other]) &&
              !writes_other(started_ranges_q[chan], started_ranges_q[other]);
        end
      end
    end
  end

  // The proof starts in reset.
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
    // One pick a cycle (iv_scheduler: the start pick is one-hot or zero).
    assume ((pick_onehot_i & (pick_onehot_i - CHANNELS'(1))) == '0);
  end

  always_comb begin
    if (rst_ni && !start_q) begin
      p_start_sources_clear : assert (!started || start_sources_clear);
      p_start_dest_clear : assert (!started || start_dest_clear);
      p_no_overtake_reserved : assert (!started || start_clear_of_reserved);
      p_started_never_stalled : assert (active_disjoint);
      p_active_ranges_held : assert (active_ranges_held);
    end
  end

endmodule
