// Bound checker of iv_group_checker: recomputes the operand ranges of the
// candidate picked in the previous cycle with plain integer arithmetic and the
// start checks from them; a started command never overlaps another channel's
// active command or older reservation, and windows and locks behave.
module iv_group_checker_checker
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8,
    parameter int unsigned NREG = 512
) (
    input logic clk_i,
    input logic rst_ni,
    input cmd_t fifo_chk_head_i[CHANNELS],
    input logic [CHANNELS-1:0] fifo_chk_head_dirty_i,
    input logic sched_chk_pick_valid_i,
    input logic [CHANNELS-1:0] sched_chk_pick_onehot_i,
    input logic sched_chk_valid_i,
    input logic [ChanW-1:0] sched_chk_chan_i,
    input logic sched_chk_ecc_err_i,
    input logic [CHANNELS-1:0] sched_chk_active_i,
    input logic [CHANNELS-1:0] sched_chk_reserved_i,
    input cmd_ranges_t chk_obs_ranges_o[CHANNELS],
    input logic [CHANNELS-1:0] chan_ok,
    input chk_verdict_e chk_sched_verdict_o,
    input err_e chk_sched_err_o,
    input logic chk_sched_cancel_o,
    input logic chk_sched_zero_o,
    input logic cand_parity_err,
    input cmd_ranges_t cand_ranges,
    input logic fe_chk_win_we_i,
    input logic [ChanW-1:0] fe_chk_win_chan_i,
    input logic fe_chk_win_sel_i,
    input logic [RegAddrW-1:0] fe_chk_win_base_i,
    input logic [RegAddrW-1:0] fe_chk_win_limit_i,
    input logic [CHANNELS-1:0] fe_chk_lock_set_i,
    input logic [CHANNELS-1:0] chk_fe_lock_o,
    input logic [RegAddrW-1:0] chk_fe_rd_base_o[CHANNELS],
    input logic [RegAddrW-1:0] chk_fe_rd_limit_o[CHANNELS],
    input logic [RegAddrW-1:0] chk_fe_wr_base_o[CHANNELS],
    input logic [RegAddrW-1:0] chk_fe_wr_limit_o[CHANNELS],
    input logic [RegAddrW-1:0] fe_chk_query_addr_i,
    input logic chk_fe_query_hit_o
);

  localparam int unsigned NumOpnd = 3;
  localparam int unsigned OpndVd = 0;
  localparam int unsigned OpndVs1 = 1;
  localparam int unsigned OpndVs2 = 2;
  localparam longint unsigned Int8Lanes = 8;
  localparam longint unsigned Int16Lanes = 4;
  localparam longint unsigned IndexLanes = 4;
  localparam longint unsigned PoolRegs = longint'(NREG);

  logic reset_active;
  logic armed_unused;

  // Checks run once a clock edge has seen the reset.
  iv_sva_arm u_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .armed_o     (armed_unused),
      .checks_off_o(reset_active)
  );

  // The candidate under check is the head picked in the previous cycle,
  // rebuilt here from the heads and the pick's one-hot.
  cmd_t pick_cmd;
  cmd_t cand_cmd_q;
  logic pick_prev_q;

  always_comb begin
    pick_cmd = '0;
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      if (sched_chk_pick_onehot_i[chan]) begin
        pick_cmd = pick_cmd | fifo_chk_head_i[chan];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sched_chk_pick_valid_i) begin
      cand_cmd_q <= pick_cmd;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_prev_q <= 1'b0;
    end else begin
      pick_prev_q <= sched_chk_pick_valid_i;
    end
  end

  // Decoded candidate of the previous cycle (the reset value during reset).
  cmd_ranges_t ranges_prev_q;

  always_ff @(posedge clk_i) begin
    ranges_prev_q <= cand_ranges;
  end

  // ---------------------------------------------------------------------------
  // Reference ranges and start checks, in 64-bit integers (nothing can wrap)
  // ---------------------------------------------------------------------------
  cmd_t cand;
  longint unsigned lanes;
  longint unsigned count_regs;
  longint unsigned scalar_regs;
  longint unsigned index_regs;
  logic [NumOpnd-1:0] ref_used;
  longint unsigned ref_head[NumOpnd];
  longint unsigned ref_regs[NumOpnd];
  longint unsigned ref_tail[NumOpnd];
  longint unsigned ref_rd_base;
  longint unsigned ref_rd_limit;
  longint unsigned ref_wr_base;
  longint unsigned ref_wr_limit;
  logic ref_elementwise;
  logic ref_gather_scatter;
  logic ref_legal;
  logic ref_range_ok;
  logic ref_window_ok;
  logic ref_overlap_ok;
  logic ref_hazard;
  logic out_hazard;
  // Reference hazard split by cause: running commands, older reservations.
  logic ref_hazard_active;
  logic ref_hazard_reserved;
  logic ref_chan_meets;
  chk_verdict_e ref_verdict;
  err_e ref_err;

  assign cand = cand_cmd_q;
  // The tag plays no part in the checks.
  logic unused_cand_tag;
  assign unused_cand_tag = ^cand.tag;

  function automatic logic spans_meet(longint unsigned head_a, longint unsigned tail_a,
                                      longint unsigned head_b, longint unsigned tail_b);
    return (head_a <= tail_b) && (head_b <= tail_a);
  endfunction

  function automatic logic range_meets(longint unsigned head_a, longint unsigned tail_a,
                                       range_t range_b);
    return range_b.valid &&
        spans_meet(head_a, tail_a, longint'(range_b.head), longint'(range_b.tail));
  endfunction

  function automatic logic out_ranges_meet(range_t range_a, range_t range_b);
    return range_a.valid && range_meets(longint'(range_a.head), longint'(range_a.tail), range_b);
  endfunction

  always_comb begin
    lanes = cand.ew16 ? Int16Lanes : Int8Lanes;
    count_regs = (longint'(cand.count) + lanes - 1) / lanes;
    scalar_regs = (longint'(cand.scalar) + lanes - 1) / lanes;
    index_regs = (longint'(cand.count) + IndexLanes - 1) / IndexLanes;

    ref_head[OpndVd] = longint'(cand.vd_head);
    ref_head[OpndVs1] = longint'(cand.vs1_head);
    ref_head[OpndVs2] = longint'(cand.vs2_head);
    ref_regs[OpndVd] = count_regs;
    ref_regs[OpndVs1] = count_regs;
    ref_regs[OpndVs2] = count_regs;
    ref_used = '0;
    ref_elementwise = 1'b0;
    ref_gather_scatter = 1'b0;
    case (cand.opcode)
      OP_ADD, OP_SUB, OP_MUL: begin
        ref_elementwise = 1'b1;
        ref_used = {!cand.scalar_form, 1'b1, 1'b1};
      end
      OP_AXPY: begin
        ref_elementwise = 1'b1;
        ref_used = '1;
      end
      OP_DOT: begin
        ref_regs[OpndVd] = 1;
        ref_used = {!cand.scalar_form, 1'b1, 1'b1};
      end
      OP_GATHER: begin
        ref_gather_scatter = 1'b1;
        ref_regs[OpndVs1] = scalar_regs;
        ref_regs[OpndVs2] = index_regs;
        ref_used = {1'b1, scalar_regs != 0, 1'b1};
      end
      OP_SCATTER: begin
        ref_gather_scatter = 1'b1;
        ref_regs[OpndVd] = scalar_regs;
        ref_regs[OpndVs2] = index_regs;
        ref_used = {1'b1, 1'b1, scalar_regs != 0};
      end
      default: begin
        ref_used = '0;
      end
    endcase
    if (cand.count == '0) begin
      ref_used = '0;
    end
    for (int unsigned opnd = 0; opnd < NumOpnd; opnd++) begin
      ref_tail[opnd] = ref_head[opnd] + ref_regs[opnd] - 1;
    end

    ref_legal = (cand.opcode >= OP_ADD) && (cand.opcode <= OP_DOT);
    if ((cand.opcode == OP_GATHER) || (cand.opcode == OP_SCATTER)) begin
      ref_legal = !cand.scalar_form;
    end
    if ((cand.opcode == OP_AXPY) && cand.scalar_form) begin
      ref_legal = 1'b0;
    end
    if ((cand.rsvd_lo != '0) || (cand.rsvd_hi != '0)) begin
      ref_legal = 1'b0;
    end

    ref_range_ok = 1'b1;
    for (int unsigned opnd = 0; opnd < NumOpnd; opnd++) begin
      if (ref_used[opnd] && (ref_tail[opnd] >= PoolRegs)) begin
        ref_range_ok = 1'b0;
      end
    end

    ref_rd_base  = 0;
    ref_rd_limit = 0;
    ref_wr_base  = 0;
    ref_wr_limit = 0;
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      if (int'(sched_chk_chan_i) == chan) begin
        ref_rd_base  = longint'(chk_fe_rd_base_o[chan]);
        ref_rd_limit = longint'(chk_fe_rd_limit_o[chan]);
        ref_wr_base  = longint'(chk_fe_wr_base_o[chan]);
        ref_wr_limit = longint'(chk_fe_wr_limit_o[chan]);
      end
    end
    ref_window_ok = 1'b1;
    if (ref_used[OpndVd] &&
        ((ref_head[OpndVd] < ref_wr_base) || (ref_tail[OpndVd] > ref_wr_limit))) begin
      ref_window_ok = 1'b0;
    end
    for (int unsigned opnd = OpndVs1; opnd <= OpndVs2; opnd++) begin
      if (ref_used[opnd] && ((ref_head[opnd] < ref_rd_base) || (ref_tail[opnd] > ref_rd_limit)))
      begin
        ref_window_ok = 1'b0;
      end
    end

    ref_overlap_ok = 1'b1;
    for (int unsigned opnd = OpndVs1; opnd <= OpndVs2; opnd++) begin
      if (ref_used[OpndVd] && ref_used[opnd] && spans_meet(
              ref_head[OpndVd], ref_tail[OpndVd], ref_head[opnd], ref_tail[opnd]
          )) begin
        if (ref_gather_scatter || (ref_elementwise && (ref_head[OpndVd] != ref_head[opnd]))) begin
          ref_overlap_ok = 1'b0;
        end
      end
    end

    // Hazards, once from the reference ranges and once from the ranges the
    // design hands to the scheduler, against active commands and older
    // reservations alike.
    ref_hazard = 1'b0;
    out_hazard = 1'b0;
    ref_hazard_active = 1'b0;
    ref_hazard_reserved = 1'b0;
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      ref_chan_meets = 1'b0;
      if ((sched_chk_active_i[chan] || sched_chk_reserved_i[chan]) &&
          (int'(sched_chk_chan_i) != chan)) begin
        for (int unsigned opnd = OpndVs1; opnd <= OpndVs2; opnd++) begin
          if (ref_used[opnd] && range_meets(
                  ref_head[opnd], ref_tail[opnd], chk_obs_ranges_o[chan].vd
              )) begin
            ref_chan_meets = 1'b1;
          end
        end
        if (ref_used[OpndVd] && (range_meets(
                ref_head[OpndVd], ref_tail[OpndVd], chk_obs_ranges_o[chan].vd
            ) || range_meets(
                ref_head[OpndVd], ref_tail[OpndVd], chk_obs_ranges_o[chan].vs1
            ) || range_meets(
                ref_head[OpndVd], ref_tail[OpndVd], chk_obs_ranges_o[chan].vs2
            ))) begin
          ref_chan_meets = 1'b1;
        end
        if (ref_chan_meets) begin
          ref_hazard = 1'b1;
          if (sched_chk_active_i[chan]) begin
            ref_hazard_active = 1'b1;
          end else begin
            ref_hazard_reserved = 1'b1;
          end
        end
        if (out_ranges_meet(
                cand_ranges.vs1, chk_obs_ranges_o[chan].vd
            ) || out_ranges_meet(
                cand_ranges.vs2, chk_obs_ranges_o[chan].vd
            ) || out_ranges_meet(
                cand_ranges.vd, chk_obs_ranges_o[chan].vd
            ) || out_ranges_meet(
                cand_ranges.vd, chk_obs_ranges_o[chan].vs1
            ) || out_ranges_meet(
                cand_ranges.vd, chk_obs_ranges_o[chan].vs2
            )) begin
          out_hazard = 1'b1;
        end
      end
    end

    ref_verdict = CHK_START;
    ref_err = ERR_NONE;
    if (!sched_chk_valid_i) begin
      ref_verdict = CHK_WAIT;
    end else if (sched_chk_ecc_err_i) begin
      ref_verdict = CHK_REJECT;
      ref_err = ERR_CMD_ECC;
    end else if (!ref_legal) begin
      ref_verdict = CHK_REJECT;
      ref_err = ERR_ILLEGAL;
    end else if (!ref_range_ok) begin
      ref_verdict = CHK_REJECT;
      ref_err = ERR_RANGE;
    end else if (!ref_window_ok) begin
      ref_verdict = CHK_REJECT;
      ref_err = ERR_WINDOW;
    end else if (!ref_overlap_ok) begin
      ref_verdict = CHK_REJECT;
      ref_err = ERR_OVERLAP;
    end else if (ref_hazard) begin
      ref_verdict = CHK_WAIT;
    end
  end

  // Ranges and decoded fields the scheduler saves at a start.
  logic start_ranges_match;
  logic start_info_match;
  range_t out_range[NumOpnd];

  assign out_range[OpndVd]  = cand_ranges.vd;
  assign out_range[OpndVs1] = cand_ranges.vs1;
  assign out_range[OpndVs2] = cand_ranges.vs2;

  always_comb begin
    start_ranges_match = 1'b1;
    for (int unsigned opnd = 0; opnd < NumOpnd; opnd++) begin
      if (out_range[opnd].valid != ref_used[opnd]) begin
        start_ranges_match = 1'b0;
      end
      if (ref_used[opnd] && ((longint'(out_range[opnd].head) != ref_head[opnd]) ||
                             (longint'(out_range[opnd].tail) != ref_tail[opnd]))) begin
        start_ranges_match = 1'b0;
      end
    end
    // The zero-count flag the scheduler retires a START with at once.
    start_info_match = (chk_sched_zero_o == (cand.count == '0));
  end

  // ---------------------------------------------------------------------------
  // Reference windows, locks and pool window query
  // ---------------------------------------------------------------------------
  logic [RegAddrW-1:0] ref_win_rd_base_q[CHANNELS];
  logic [RegAddrW-1:0] ref_win_rd_limit_q[CHANNELS];
  logic [RegAddrW-1:0] ref_win_wr_base_q[CHANNELS];
  logic [RegAddrW-1:0] ref_win_wr_limit_q[CHANNELS];
  logic [CHANNELS-1:0] ref_lock_q;
  logic [CHANNELS-1:0] windows_match;
  logic ref_query_hit;

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : gen_ref_window
    logic win_write_here;

    assign win_write_here = fe_chk_win_we_i && (int'(fe_chk_win_chan_i) == chan);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ref_win_rd_base_q[chan]  <= '0;
        ref_win_rd_limit_q[chan] <= RegAddrW'(NREG - 1);
        ref_win_wr_base_q[chan]  <= '0;
        ref_win_wr_limit_q[chan] <= RegAddrW'(NREG - 1);
      end else if (win_write_here && fe_chk_win_sel_i) begin
        ref_win_wr_base_q[chan]  <= fe_chk_win_base_i;
        ref_win_wr_limit_q[chan] <= fe_chk_win_limit_i;
      end else if (win_write_here) begin
        ref_win_rd_base_q[chan]  <= fe_chk_win_base_i;
        ref_win_rd_limit_q[chan] <= fe_chk_win_limit_i;
      end
    end

    assign windows_match[chan] = (chk_fe_rd_base_o[chan] == ref_win_rd_base_q[chan]) &&
        (chk_fe_rd_limit_o[chan] == ref_win_rd_limit_q[chan]) &&
        (chk_fe_wr_base_o[chan] == ref_win_wr_base_q[chan]) &&
        (chk_fe_wr_limit_o[chan] == ref_win_wr_limit_q[chan]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_lock_q <= '0;
    end else begin
      ref_lock_q <= ref_lock_q | fe_chk_lock_set_i;
    end
  end

  always_comb begin
    ref_query_hit = 1'b0;
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      if (sched_chk_active_i[chan] && (out_ranges_meet(
              '{valid: 1'b1, head: fe_chk_query_addr_i, tail: fe_chk_query_addr_i},
              chk_obs_ranges_o[chan].vd
          ) || out_ranges_meet(
              '{valid: 1'b1, head: fe_chk_query_addr_i, tail: fe_chk_query_addr_i},
              chk_obs_ranges_o[chan].vs1
          ) || out_ranges_meet(
              '{valid: 1'b1, head: fe_chk_query_addr_i, tail: fe_chk_query_addr_i},
              chk_obs_ranges_o[chan].vs2
          ))) begin
        ref_query_hit = 1'b1;
      end
      // Ranges not known good this cycle refuse the write.
      if (sched_chk_active_i[chan] && !chan_ok[chan]) begin
        ref_query_hit = 1'b1;
      end
    end
  end

  // Why a check may be cancelled: an odd candidate register, or a channel
  // whose ranges it compares against with a dirty head, or tails that are
  // stale or odd.
  logic cancel_ref;

  always_comb begin
    cancel_ref = cand_parity_err;
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      if ((sched_chk_active_i[chan] || sched_chk_reserved_i[chan]) &&
          (int'(sched_chk_chan_i) != chan) && !chan_ok[chan]) begin
        cancel_ref = 1'b1;
      end
    end
    cancel_ref = cancel_ref && sched_chk_valid_i;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic verdict_start;
  logic verdict_reject;
  logic verdict_wait;

  assign verdict_start  = (chk_sched_verdict_o == CHK_START);
  assign verdict_reject = (chk_sched_verdict_o == CHK_REJECT);
  assign verdict_wait   = (chk_sched_verdict_o == CHK_WAIT);

  // The scheduler registers the candidate when it picks it; a check without
  // a pick in the previous cycle would read a stale decode.
  a_check_follows_pick :
  assert property (@(posedge clk_i) disable iff (reset_active) sched_chk_valid_i |-> pick_prev_q);

  // The decode is selected by the pick's one-hot: at most one channel, and
  // exactly one when a head is picked.
  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (reset_active) $onehot0(
      sched_chk_pick_onehot_i
  ) && (!sched_chk_pick_valid_i || $onehot(
      sched_chk_pick_onehot_i
  )));

  a_verdict_encoded :
  assert property (@(posedge clk_i) disable iff (reset_active)
      verdict_start || verdict_reject || verdict_wait);

  a_idle_waits :
  assert property (@(posedge clk_i) disable iff (reset_active) !sched_chk_valid_i |-> verdict_wait);

  a_reject_has_error :
  assert property (@(posedge clk_i) disable iff (reset_active)
      verdict_reject |-> (chk_sched_err_o != ERR_NONE));

  a_start_no_error :
  assert property (@(posedge clk_i) disable iff (reset_active)
      verdict_start |-> (chk_sched_err_o == ERR_NONE));

  a_wait_no_error :
  assert property (@(posedge clk_i) disable iff (reset_active)
      verdict_wait |-> (chk_sched_err_o == ERR_NONE));

  // The property the engine's freedom from conflicts and deadlock rests on.
  a_start_no_hazard :
  assert property (@(posedge clk_i) disable iff (reset_active)
      verdict_start && !chk_sched_cancel_o |-> !(ref_hazard || out_hazard));

  a_verdict_as_reference :
  assert property (@(posedge clk_i) disable iff (reset_active)
      sched_chk_valid_i && !chk_sched_cancel_o |-> (chk_sched_verdict_o == ref_verdict));

  a_error_as_reference :
  assert property (@(posedge clk_i) disable iff (reset_active)
      sched_chk_valid_i && !chk_sched_cancel_o |-> (chk_sched_err_o == ref_err));

  a_cancel_as_reference :
  assert property (@(posedge clk_i) disable iff (reset_active) chk_sched_cancel_o == cancel_ref);

  // A channel's ranges are not good in a cycle its head is dirty.
  a_dirty_not_ok :
  assert property (@(posedge clk_i) disable iff (reset_active)
      (chan_ok & fifo_chk_head_dirty_i) == '0);

  c_cancel :
  cover property (@(posedge clk_i) disable iff (reset_active) chk_sched_cancel_o);

  // A cancelled check decides nothing, so its registered decode may hold an
  // upset bit: the decode checks apply to the checks that count.
  a_start_ranges :
  assert property (@(posedge clk_i) disable iff (reset_active) verdict_start && !chk_sched_cancel_o |-> start_ranges_match);

  a_windows :
  assert property (@(posedge clk_i) disable iff (reset_active) &windows_match);

  a_lock_set_only :
  assert property (@(posedge clk_i) disable iff (reset_active) chk_fe_lock_o == ref_lock_q);

  a_query_hit :
  assert property (@(posedge clk_i) disable iff (reset_active) chk_fe_query_hit_o == ref_query_hit);

  // Every verdict but a rejection hands over the picked command's decode:
  // the scheduler saves the ranges of a WAIT as the channel's reservation,
  // which later candidates are checked against.
  a_wait_ranges :
  assert property (@(posedge clk_i) disable iff (reset_active)
      sched_chk_valid_i && verdict_wait && !chk_sched_cancel_o |-> start_ranges_match);

  a_zero_flag :
  assert property (@(posedge clk_i) disable iff (reset_active)
      sched_chk_valid_i && !chk_sched_cancel_o |-> start_info_match);

  // The decode is loaded in the pick cycle only: without a pick the decoded
  // fields hold, whatever the pick lines carry.
  a_decode_holds_without_pick :
  assert property (@(posedge clk_i) disable iff (reset_active)
      !pick_prev_q |-> (cand_ranges == ranges_prev_q));

  c_start :
  cover property (@(posedge clk_i) disable iff (reset_active) verdict_start);

  c_start_zero_count :
  cover property (@(posedge clk_i) disable iff (reset_active) verdict_start && (cand.count == '0));

  c_start_in_place :
  cover property (@(posedge clk_i) disable iff (reset_active)
      verdict_start && ref_elementwise && cand_ranges.vd.valid &&
      (cand.vd_head == cand.vs1_head));

  // Gather and scatter: starts, a zero scalar
  // (no source or destination range), overlap rejections and hazards.
  c_start_gather :
  cover property (@(posedge clk_i) disable iff (reset_active)
      verdict_start && (cand.opcode == OP_GATHER) && (cand.count != '0));

  c_start_scatter :
  cover property (@(posedge clk_i) disable iff (reset_active)
      verdict_start && (cand.opcode == OP_SCATTER) && (cand.count != '0));

  c_start_gs_scalar_zero :
  cover property (@(posedge clk_i) disable iff (reset_active)
      verdict_start && ref_gather_scatter && (cand.count != '0) && (cand.scalar == '0));

  c_reject_gs_overlap :
  cover property (@(posedge clk_i) disable iff (reset_active)
      ref_gather_scatter && (chk_sched_err_o == ERR_OVERLAP));

  c_reject_gs_range_scalar :
  cover property (@(posedge clk_i) disable iff (reset_active)
      ref_gather_scatter && (chk_sched_err_o == ERR_RANGE) && (scalar_regs > PoolRegs));

  c_wait_gs :
  cover property (@(posedge clk_i) disable iff (reset_active)
      sched_chk_valid_i && verdict_wait && ref_gather_scatter);

  c_start_beside_active :
  cover property (@(posedge clk_i) disable iff (reset_active)
      verdict_start && (sched_chk_active_i != '0));

  c_hazard_wait :
  cover property (@(posedge clk_i) disable iff (reset_active) sched_chk_valid_i && verdict_wait);

  logic cand_in_reserved;

  always_comb begin
    cand_in_reserved = 1'b0;
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      if ((int'(sched_chk_chan_i) == chan) && sched_chk_reserved_i[chan]) begin
        cand_in_reserved = 1'b1;
      end
    end
  end

  // A reservation is never also an active command of the same channel.
  a_reserved_not_active :
  assert property (@(posedge clk_i) disable iff (reset_active)
      (sched_chk_reserved_i & sched_chk_active_i) == '0);

  // A candidate is never compared with its own reservation.
  a_reserved_not_candidate :
  assert property (@(posedge clk_i) disable iff (reset_active)
      sched_chk_valid_i |-> !cand_in_reserved);

  // The pool window query ignores reservations.
  c_query_reserved_only :
  cover property (@(posedge clk_i) disable iff (reset_active)
      !chk_fe_query_hit_o && (sched_chk_reserved_i != '0));

  // A wait caused by an older reservation alone, with no running conflict.
  c_wait_reserved_only :
  cover property (@(posedge clk_i) disable iff (reset_active)
      sched_chk_valid_i && verdict_wait && ref_hazard_reserved && !ref_hazard_active);

  c_wait_active_and_reserved :
  cover property (@(posedge clk_i) disable iff (reset_active)
      sched_chk_valid_i && verdict_wait && ref_hazard_reserved && ref_hazard_active);

  c_reject_cmd_ecc :
  cover property (@(posedge clk_i) disable iff (reset_active) chk_sched_err_o == ERR_CMD_ECC);

  c_reject_illegal :
  cover property (@(posedge clk_i) disable iff (reset_active) chk_sched_err_o == ERR_ILLEGAL);

  c_reject_range :
  cover property (@(posedge clk_i) disable iff (reset_active) chk_sched_err_o == ERR_RANGE);

  c_reject_window :
  cover property (@(posedge clk_i) disable iff (reset_active) chk_sched_err_o == ERR_WINDOW);

  c_reject_overlap :
  cover property (@(posedge clk_i) disable iff (reset_active) chk_sched_err_o == ERR_OVERLAP);

  c_query_hit :
  cover property (@(posedge clk_i) disable iff (reset_active) chk_fe_query_hit_o);

  c_lock_set :
  cover property (@(posedge clk_i) disable iff (reset_active) chk_fe_lock_o != '0);


  // ---------------------------------------------------------------------------
  // Twins of the formal properties (group_checker)
  // ---------------------------------------------------------------------------
  // a_start_no_hazard twins p_start_sources_clear, p_start_dest_clear and
  // p_no_overtake_reserved; a_start_ranges and a_wait_ranges twin
  // p_decode_matches_spec; a_verdict_as_reference and a_error_as_reference
  // twin p_illegal_rejected and p_range_rejected. p_started_never_stalled is
  // twinned by a_no_conflict in the scheduler's checker, which sees the
  // active set.
  // ---------------------------------------------------------------------------
  // End of the twins of the formal properties
  // ---------------------------------------------------------------------------

endmodule

bind iv_group_checker iv_group_checker_checker #(
    .CHANNELS(CHANNELS),
    .NREG    (NREG)
) u_iv_group_checker_checker (.*);
