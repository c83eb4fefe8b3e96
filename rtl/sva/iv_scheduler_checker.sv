// Bound assertions of iv_scheduler: active commands never conflict, a started
// command never falls back to waiting, reservations follow an age model, at
// most one context per channel in the sequencer, FIFO pops only on retirement
// or rejection, WAITING exactly while commands are queued, WRITTEN and sticky
// flags follow the write queue; covers.
module iv_scheduler_checker
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        init_done_i,
    input logic         [CHANNELS-1:0] fifo_sched_head_valid_i,
    input logic         [         3:0] fifo_sched_level_i       [CHANNELS],
    input cmd_t                        fifo_sched_head_fixed_i  [CHANNELS],
    input logic         [CHANNELS-1:0] fifo_sched_head_dirty_i,
    input logic         [CHANNELS-1:0] fifo_sched_head_ecc_err_i,
    input logic         [CHANNELS-1:0] sched_fifo_pop_o,
    input logic         [CHANNELS-1:0] sched_fifo_flush_o,
    input logic                        sched_chk_pick_valid_o,
    input logic         [CHANNELS-1:0] sched_chk_pick_onehot_o,
    input logic                        sched_chk_valid_o,
    input logic         [   ChanW-1:0] sched_chk_chan_o,
    input logic                        sched_chk_ecc_err_o,
    input err_e                        chk_sched_err_i,
    input chk_verdict_e                chk_sched_verdict_i,
    input logic                        chk_sched_cancel_i,
    input logic                        chk_sched_zero_i,
    input logic         [CHANNELS-1:0] sched_chk_active_o,
    input logic         [CHANNELS-1:0] sched_chk_reserved_o,
    input logic                        sched_seq_ctx_valid_o,
    input slice_ctx_t                  sched_seq_ctx_o,
    input logic                        seq_sched_ctx_ready_i,
    input logic                        seq_sched_rpt_valid_i,
    input slice_rpt_t                  seq_sched_rpt_i,
    input logic                        dp_sched_abort_valid_i,
    input logic         [   ChanW-1:0] dp_sched_abort_chan_i,
    input err_e                        dp_sched_abort_code_i,
    input logic                        gs_sched_abort_valid_i,
    input logic         [   ChanW-1:0] gs_sched_abort_chan_i,
    input err_e                        gs_sched_abort_code_i,
    input logic                        wq_sched_retire_valid_i,
    input logic         [   ChanW-1:0] wq_sched_retire_chan_i,
    input logic                        wq_sched_retire_aborted_i,
    input logic                        wq_sched_write_valid_i,
    input logic         [   ChanW-1:0] wq_sched_write_chan_i,
    input logic         [   StepW-1:0] wq_sched_write_inc_i,
    input logic                        wq_sched_flag_valid_i,
    input logic         [   ChanW-1:0] wq_sched_flag_chan_i,
    input logic         [   FlagW-1:0] wq_sched_flags_i,
    input logic         [CHANNELS-1:0] fe_sched_push_i,
    input logic         [CHANNELS-1:0] fe_sched_resume_i,
    input logic         [CHANNELS-1:0] fe_sched_flush_i,
    input logic         [CHANNELS-1:0] fe_sched_clear_flags_i,
    input logic         [CHANNELS-1:0] sched_fe_done_o,
    input logic         [CHANNELS-1:0] sched_fe_error_o,
    input logic         [CHANNELS-1:0] sched_fe_flag_o,
    input cmd_info_t                   sched_dp_info_o          [CHANNELS],
    input chan_status_t                sched_fe_status_o        [CHANNELS],
    input chan_state_e                 chan_state_q             [CHANNELS],
    input logic         [CHANNELS-1:0] chan_in_seq_q,
    input logic         [CHANNELS-1:0] chan_all_issued_q,
    input logic         [CHANNELS-1:0] chan_reserved_q,
    input logic         [CHANNELS-1:0] chan_older_q             [CHANNELS]
);

  function automatic logic ranges_overlap(input range_t range_a, input range_t range_b);
    return range_a.valid && range_b.valid && (range_a.head <= range_b.tail) &&
        (range_b.head <= range_a.tail);
  endfunction

  // The hazard rule: neither destination overlaps any used range of the other
  // command, and no source of one overlaps the destination of the other.
  function automatic logic cmds_conflict(input cmd_ranges_t cmd_a, input cmd_ranges_t cmd_b);
    return ranges_overlap(cmd_a.vd, cmd_b.vd) || ranges_overlap(cmd_a.vd, cmd_b.vs1) ||
        ranges_overlap(cmd_a.vd, cmd_b.vs2) || ranges_overlap(cmd_b.vd, cmd_a.vs1) ||
        ranges_overlap(cmd_b.vd, cmd_a.vs2);
  endfunction

  // Reference decode of a command, written from the command format: the
  // operand ranges of the start-check table and the decoded fields.
  function automatic longint group_regs(input longint elements, input longint lanes);
    return (elements + lanes - 1) / lanes;
  endfunction

  function automatic range_t ref_range(input logic used, input logic [RegAddrW-1:0] head,
                                       input longint regs);
    range_t value;
    value.valid = used && (regs != 0);
    value.head  = head;
    value.tail  = RegAddrW'(longint'(head) + regs - 1);
    return value;
  endfunction

  function automatic cmd_ranges_t ref_ranges(input cmd_t cmd);
    cmd_ranges_t value;
    longint lanes;
    longint count_regs;
    longint scalar_regs;
    longint index_regs;
    logic unused_fields;
    unused_fields = ^{cmd.rsvd_hi, cmd.tag, cmd.rsvd_lo};
    lanes = cmd.ew16 ? 4 : 8;
    count_regs = group_regs(longint'(cmd.count), lanes);
    scalar_regs = group_regs(longint'(cmd.scalar), lanes);
    index_regs = group_regs(longint'(cmd.count), 4);
    value = '0;
    case (cmd.opcode)
      OP_ADD, OP_SUB, OP_MUL, OP_AXPY: begin
        value.vd = ref_range(1'b1, cmd.vd_head, count_regs);
        value.vs1 = ref_range(1'b1, cmd.vs1_head, count_regs);
        value.vs2 =
            ref_range(!cmd.scalar_form || (cmd.opcode == OP_AXPY), cmd.vs2_head, count_regs);
      end
      OP_DOT: begin
        value.vd  = ref_range(1'b1, cmd.vd_head, (cmd.count != '0) ? 1 : 0);
        value.vs1 = ref_range(1'b1, cmd.vs1_head, count_regs);
        value.vs2 = ref_range(!cmd.scalar_form, cmd.vs2_head, count_regs);
      end
      OP_GATHER: begin
        value.vd  = ref_range(1'b1, cmd.vd_head, count_regs);
        value.vs1 = ref_range(cmd.count != '0, cmd.vs1_head, scalar_regs);
        value.vs2 = ref_range(1'b1, cmd.vs2_head, index_regs);
      end
      OP_SCATTER: begin
        value.vd  = ref_range(cmd.count != '0, cmd.vd_head, scalar_regs);
        value.vs1 = ref_range(1'b1, cmd.vs1_head, count_regs);
        value.vs2 = ref_range(1'b1, cmd.vs2_head, index_regs);
      end
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic cmd_info_t ref_info(input cmd_t cmd);
    cmd_info_t value;
    longint lanes;
    longint steps;
    logic unused_rsvd;
    unused_rsvd = ^{cmd.rsvd_hi, cmd.rsvd_lo};
    lanes = cmd.ew16 ? 4 : 8;
    steps = group_regs(longint'(cmd.count), lanes);
    value.exe = exe_e'((cmd.opcode >= OP_ADD && cmd.opcode <= OP_SCATTER) ? cmd.opcode - 6'd1 : 6'd0);
    value.ew16 = cmd.ew16;
    value.scalar_form = cmd.scalar_form;
    value.tag = cmd.tag;
    value.scalar = cmd.scalar;
    value.vd_head = cmd.vd_head;
    value.vs1_head = cmd.vs1_head;
    value.vs2_head = cmd.vs2_head;
    value.nsteps = StepW'(steps);
    value.last_lanes = LaneCntW'((cmd.count == '0) ? lanes : longint'(cmd.count) - (steps - 1) * lanes);
    return value;
  endfunction

  logic checks_off;
  logic armed_unused;

  // Checks run once a clock edge has seen the reset.
  iv_sva_arm u_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .armed_o     (armed_unused),
      .checks_off_o(checks_off)
  );

  // Per-channel views as packed module-level vectors: Verilator mis-evaluates
  // temporal properties on generate-local signals and unpacked-array elements.
  logic                                         ctx_handshake;
  logic                                         verdict_live;
  logic                                         verdict_pending;
  chan_state_e  [   CHANNELS-1:0]               state_now;
  cmd_info_t    [   CHANNELS-1:0]               info_now;
  cmd_t         [   CHANNELS-1:0]               head_now;
  chan_status_t [   CHANNELS-1:0]               status_now;
  logic         [   CHANNELS-1:0]               running;
  logic         [   CHANNELS-1:0]               fifo_queued;
  logic         [   CHANNELS-1:0]               verdict_hit;
  logic         [   CHANNELS-1:0]               start_hit;
  logic         [   CHANNELS-1:0]               reject_hit;
  logic         [   CHANNELS-1:0]               ctx_hit;
  logic         [   CHANNELS-1:0]               rpt_hit;
  logic         [   CHANNELS-1:0]               write_hit;
  logic         [   CHANNELS-1:0]               flag_hit;
  logic         [   CHANNELS-1:0][   FlagW-1:0] flags_kept;
  logic         [   CHANNELS-1:0][   FlagW-1:0] flags_expected;
  logic         [   CHANNELS-1:0]               flag_event_expected;
  logic         [   CHANNELS-1:0]               retire_hit;
  logic         [   CHANNELS-1:0]               abort_hit;
  logic         [   CHANNELS-1:0]               resume_hit;
  logic         [   CHANNELS-1:0][   StepW-1:0] written_with_event;
  logic         [   CHANNELS-1:0][CHANNELS-1:0] pair_conflict;
  logic         [   CHANNELS-1:0]               slice_seen_q;
  // Widened so that a channel number indexes them for any CHANNELS.
  logic         [MaxChannels-1:0]               in_seq_all;
  logic         [MaxChannels-1:0]               all_issued_all;

  // Reference reservations: taken on a channel's first WAIT, ended when it
  // leaves WAITING, aged by a stamp from a counter that never wraps in a run.
  logic                                         cand_reserved_ref;
  logic         [   CHANNELS-1:0]               cand_self;
  logic         [   CHANNELS-1:0]               resv_take_ref;
  logic         [   CHANNELS-1:0]               resv_ref_q;
  logic         [   CHANNELS-1:0]               resv_ref_d;
  logic         [   CHANNELS-1:0][        31:0] resv_stamp_q;
  logic         [           31:0]               resv_count_q;
  cmd_ranges_t  [   CHANNELS-1:0]               resv_ranges_q;
  cmd_ranges_t  [   CHANNELS-1:0]               ranges_now;
  logic         [   CHANNELS-1:0]               reserved_mask_ref;
  logic         [   CHANNELS-1:0]               cand_older_ref;
  logic         [   CHANNELS-1:0]               active_conflict;
  logic         [   CHANNELS-1:0]               resv_ranges_match;
  logic                                         age_matrix_match;
  logic                                         cand_oldest;

  // Values of the previous cycle, for properties that compare across an edge.
  logic                                         init_done_prev_q;
  logic         [   CHANNELS-1:0]               in_seq_prev_q;
  cmd_info_t                                    chk_info_prev_q;
  cmd_ranges_t                                  cand_ranges_ref;
  err_e         [   CHANNELS-1:0]               abort_code_ref_q;
  err_e                                         chk_err_prev_q;
  logic         [       TagW-1:0]               cand_tag_prev_q;
  // The candidate under check: the head picked in the previous cycle,
  // rebuilt from the heads and the pick's one-hot.
  cmd_t                                         pick_cmd;
  cmd_t                                         cand_cmd_q;
  logic         [MaxChannels-1:0]               pick_onehot_prev_q;
  logic         [   CHANNELS-1:0][   FlagW-1:0] flags_expected_prev_q;
  logic         [   CHANNELS-1:0]               flag_event_expected_prev_q;
  logic         [      StepW-1:0]               rpt_next_step_prev_q;
  logic                                         rpt_all_issued_prev_q;
  slice_ctx_t                                   ctx_prev_q;
  cmd_info_t    [   CHANNELS-1:0]               info_prev_q;
  logic         [   CHANNELS-1:0][   StepW-1:0] written_with_event_prev_q;
  logic         [   CHANNELS-1:0][    TagW-1:0] tag_prev_q;

  assign ctx_handshake = sched_seq_ctx_valid_o && seq_sched_ctx_ready_i;
  assign in_seq_all = MaxChannels'(chan_in_seq_q);
  assign all_issued_all = MaxChannels'(chan_all_issued_q);
  // A cancelled check applies nothing.
  assign verdict_pending = sched_chk_valid_o && (32'(sched_chk_chan_o) < CHANNELS) &&
      (state_now[sched_chk_chan_o] == CH_WAITING);
  assign verdict_live = verdict_pending && !chk_sched_cancel_i;
  assign cand_ranges_ref = ref_ranges(cand_cmd_q);

  for (genvar chan_idx = 0; chan_idx < CHANNELS; chan_idx++) begin : gen_view
    localparam logic [ChanW-1:0] ChanId = ChanW'(chan_idx);

    assign state_now[chan_idx] = chan_state_q[chan_idx];
    assign info_now[chan_idx] = sched_dp_info_o[chan_idx];
    assign head_now[chan_idx] = fifo_sched_head_fixed_i[chan_idx];
    assign status_now[chan_idx] = sched_fe_status_o[chan_idx];
    assign running[chan_idx] = (chan_state_q[chan_idx] == CH_ACTIVE) ||
        (chan_state_q[chan_idx] == CH_ABORTING);
    assign fifo_queued[chan_idx] = (fifo_sched_level_i[chan_idx] != '0);
    assign verdict_hit[chan_idx] = verdict_live && (sched_chk_chan_o == ChanId);
    assign start_hit[chan_idx] = verdict_hit[chan_idx] && (chk_sched_verdict_i == CHK_START);
    assign reject_hit[chan_idx] = verdict_hit[chan_idx] && (chk_sched_verdict_i == CHK_REJECT);
    assign ctx_hit[chan_idx] = ctx_handshake && (sched_seq_ctx_o.chan == ChanId);
    assign rpt_hit[chan_idx] = seq_sched_rpt_valid_i && (seq_sched_rpt_i.chan == ChanId);
    assign write_hit[chan_idx] = wq_sched_write_valid_i && (wq_sched_write_chan_i == ChanId);
    assign flag_hit[chan_idx] = wq_sched_flag_valid_i && (wq_sched_flag_chan_i == ChanId) &&
        running[chan_idx];
    assign abort_hit[chan_idx] = (dp_sched_abort_valid_i && (dp_sched_abort_chan_i == ChanId)) ||
        (gs_sched_abort_valid_i && (gs_sched_abort_chan_i == ChanId));
    assign retire_hit[chan_idx] = wq_sched_retire_valid_i && (wq_sched_retire_chan_i == ChanId);
    assign resume_hit[chan_idx] = (chan_state_q[chan_idx] == CH_HALTED) &&
        fe_sched_resume_i[chan_idx] && !fe_sched_flush_i[chan_idx];
    assign written_with_event[chan_idx] = status_now[chan_idx].written +
        (write_hit[chan_idx] ? wq_sched_write_inc_i : '0);
    // Sticky flags: a flag set in the cycle of a clear survives it.
    assign flags_kept[chan_idx] = status_now[chan_idx].flags &
        ~{FlagW{fe_sched_clear_flags_i[chan_idx]}};
    assign flags_expected[chan_idx] = flags_kept[chan_idx] |
        (flag_hit[chan_idx] ? wq_sched_flags_i : '0);
    assign flag_event_expected[chan_idx] = |(flags_expected[chan_idx] & ~flags_kept[chan_idx]);

    assign ranges_now[chan_idx] = ref_ranges(head_now[chan_idx]);
    assign cand_self[chan_idx] = (sched_chk_chan_o == ChanId);
    assign resv_take_ref[chan_idx] = verdict_hit[chan_idx] &&
        (chk_sched_verdict_i == CHK_WAIT) && !resv_ref_q[chan_idx];
    // The design's ways out of WAITING: START, REJECT, or the head going away.
    assign resv_ref_d[chan_idx] = (resv_ref_q[chan_idx] || resv_take_ref[chan_idx]) &&
        !start_hit[chan_idx] && !reject_hit[chan_idx] && fifo_sched_head_valid_i[chan_idx];
    assign active_conflict[chan_idx] = running[chan_idx] && !cand_self[chan_idx] && cmds_conflict(
        cand_ranges_ref, ranges_now[chan_idx]
    );
    assign resv_ranges_match[chan_idx] = !resv_ref_q[chan_idx] ||
        (ranges_now[chan_idx] == resv_ranges_q[chan_idx]);

    for (genvar other_idx = 0; other_idx < CHANNELS; other_idx++) begin : gen_pair
      assign pair_conflict[chan_idx][other_idx] = (other_idx > chan_idx) &&
          sched_chk_active_o[chan_idx] && sched_chk_active_o[other_idx] &&
          cmds_conflict(
          ranges_now[chan_idx], ranges_now[other_idx]
      );
    end
  end

  always_ff @(posedge clk_i) begin
    init_done_prev_q           <= init_done_i;
    in_seq_prev_q              <= chan_in_seq_q;
    chk_info_prev_q            <= ref_info(cand_cmd_q);
    chk_err_prev_q             <= chk_sched_err_i;
    cand_tag_prev_q            <= cand_cmd_q.tag;
    flags_expected_prev_q      <= flags_expected;
    flag_event_expected_prev_q <= flag_event_expected;
    pick_onehot_prev_q         <= MaxChannels'(sched_chk_pick_onehot_o);
    if (sched_chk_pick_valid_o) begin
      cand_cmd_q <= pick_cmd;
    end
    rpt_next_step_prev_q      <= seq_sched_rpt_i.next_step;
    rpt_all_issued_prev_q     <= seq_sched_rpt_i.all_issued;
    ctx_prev_q                <= sched_seq_ctx_o;
    info_prev_q               <= info_now;
    written_with_event_prev_q <= written_with_event;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      tag_prev_q[chan] <= status_now[chan].tag;
    end
  end

  always_comb begin
    pick_cmd = '0;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (sched_chk_pick_onehot_o[chan]) begin
        pick_cmd = pick_cmd | head_now[chan];
      end
    end
  end

  // The cause of each abort, as the abort inputs gave it.
  always_ff @(posedge clk_i) begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if ((state_now[chan] == CH_ACTIVE) && abort_hit[chan]) begin
        abort_code_ref_q[chan] <= (dp_sched_abort_valid_i && (32'(dp_sched_abort_chan_i) == chan)) ?
            dp_sched_abort_code_i : gs_sched_abort_code_i;
      end
    end
  end

  // A zero-count flag from the checker agrees with the candidate's count.
  a_zero_flag :
  assert property (@(posedge clk_i) disable iff (checks_off)
      verdict_live && (chk_sched_verdict_i == CHK_START) |->
      (chk_sched_zero_i == (cand_cmd_q.count == '0)));

  // A dirty, correctable head is never registered as the candidate.
  a_dirty_pick_cancelled :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (sched_chk_pick_onehot_o & fifo_sched_head_dirty_i & ~fifo_sched_head_ecc_err_i) == '0);

  // Reference reservations, stamps and the ranges saved at the first WAIT.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_ref_q   <= '0;
      resv_count_q <= '0;
    end else begin
      resv_ref_q <= resv_ref_d;
      if (|resv_take_ref) begin
        resv_count_q <= resv_count_q + 32'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (resv_take_ref[chan]) begin
        resv_stamp_q[chan]  <= resv_count_q;
        resv_ranges_q[chan] <= cand_ranges_ref;
      end
    end
  end

  // The expected mask: reservations older than the candidate's, or all of them
  // when it holds none, never the candidate itself; and the design's age
  // matrix agrees with the stamps on every pair of live reservations.
  always_comb begin
    cand_reserved_ref = |(resv_ref_q & cand_self);
    cand_older_ref = '0;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      for (int other = 0; other < CHANNELS; other++) begin
        if (cand_self[other] && (resv_stamp_q[chan] < resv_stamp_q[other])) begin
          cand_older_ref[chan] = 1'b1;
        end
      end
    end
    reserved_mask_ref = resv_ref_q & ~cand_self & ({CHANNELS{!cand_reserved_ref}} | cand_older_ref);
    cand_oldest = cand_reserved_ref && ((resv_ref_q & cand_older_ref & ~cand_self) == '0);
    age_matrix_match = 1'b1;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      for (int other = 0; other < CHANNELS; other++) begin
        if (resv_ref_q[chan] && resv_ref_q[other] && (chan != other) &&
            (chan_older_q[chan][other] != (resv_stamp_q[chan] < resv_stamp_q[other]))) begin
          age_matrix_match = 1'b0;
        end
      end
    end
  end

  // Pick and check: a channel is eligible for the pick while its head is
  // valid, it is waiting, it has no context in the sequencer and it is not
  // the candidate under check; the pick of cycle t is checked in t+1.
  // Registered views of the pick cycle let the check-cycle properties look
  // back across the edge without temporal operators on array elements.
  logic        [   CHANNELS-1:0] pick_eligible;
  logic        [MaxChannels-1:0] pick_eligible_prev_q;
  logic        [MaxChannels-1:0] pop_or_flush_prev_q;
  logic        [   CHANNELS-1:0] start_live;
  logic        [   CHANNELS-1:0] start_live_prev_q;
  logic        [   CHANNELS-1:0] wait_hit;
  logic        [   CHANNELS-1:0] wait_hit_prev_q;
  cmd_ranges_t                   chk_ranges_prev_q;
  logic        [   CHANNELS-1:0] ranges_visible;
  logic        [   CHANNELS-1:0] start_visible;

  for (genvar chan_idx = 0; chan_idx < CHANNELS; chan_idx++) begin : gen_pick_view
    assign pick_eligible[chan_idx] = fifo_sched_head_valid_i[chan_idx] &&
        (state_now[chan_idx] == CH_WAITING) && !chan_in_seq_q[chan_idx] &&
        !(sched_chk_valid_o && cand_self[chan_idx]);
    // A start with steps to run; a zero count retires in its start cycle.
    assign start_live[chan_idx] = start_hit[chan_idx] && !chk_sched_zero_i;
    assign wait_hit[chan_idx] = verdict_hit[chan_idx] && (chk_sched_verdict_i == CHK_WAIT);
    assign ranges_visible[chan_idx] = (ranges_now[chan_idx] == chk_ranges_prev_q);
    // In the cycle after its start the command is an active command, with
    // the ranges it was checked with, for whichever candidate is checked.
    assign start_visible[chan_idx] = !start_live_prev_q[chan_idx] ||
        (sched_chk_active_o[chan_idx] && ranges_visible[chan_idx]);
  end

  always_ff @(posedge clk_i) begin
    pick_eligible_prev_q <= MaxChannels'(pick_eligible);
    pop_or_flush_prev_q  <= MaxChannels'(sched_fifo_pop_o | sched_fifo_flush_o);
    start_live_prev_q    <= start_live;
    wait_hit_prev_q      <= wait_hit;
    chk_ranges_prev_q    <= cand_ranges_ref;
  end

  // Channels that have had a slice since reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_seen_q <= '0;
    end else begin
      slice_seen_q <= slice_seen_q | ctx_hit;
    end
  end

  // ---------------------------------------------------------------------------
  // Whole-scheduler properties
  // ---------------------------------------------------------------------------
  // A candidate is only ever a channel waiting for its verdict.
  a_cand_waiting :
  assert property (@(posedge clk_i) disable iff (checks_off) sched_chk_valid_o |-> verdict_pending);

  // No command starts before the pool is zeroized.
  a_cand_after_init :
  assert property (@(posedge clk_i) disable iff (checks_off) sched_chk_valid_o |-> init_done_prev_q);

  // At most one channel enters the sequencer a cycle, through the handshake.
  a_one_context :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(
      chan_in_seq_q & ~in_seq_prev_q
  ));

  // An offered context is an active channel with steps left, not in the
  // sequencer.
  a_offer_eligible :
  assert property (@(posedge clk_i) disable iff (checks_off)
      sched_seq_ctx_valid_o |-> (32'(sched_seq_ctx_o.chan) < CHANNELS) &&
      !in_seq_all[sched_seq_ctx_o.chan] && !all_issued_all[sched_seq_ctx_o.chan] &&
      (state_now[sched_seq_ctx_o.chan] == CH_ACTIVE));

  // The candidate under check is the one picked in the previous cycle.
  a_cand_picked :
  assert property (@(posedge clk_i) disable iff (checks_off)
      sched_chk_pick_valid_o |=> sched_chk_valid_o);

  a_no_check_without_pick :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !sched_chk_pick_valid_o |=> !sched_chk_valid_o);

  // The checker selects the picked head's decode by the one-hot: at most one
  // channel, exactly one when a head is picked, none otherwise.
  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(
      sched_chk_pick_onehot_o
  ) && (sched_chk_pick_valid_o ? $onehot(
      sched_chk_pick_onehot_o
  ) : (sched_chk_pick_onehot_o == '0)));

  // The one-hot names the channel registered as the candidate.
  a_pick_onehot_cand :
  assert property (@(posedge clk_i) disable iff (checks_off)
      sched_chk_valid_o |-> (32'(sched_chk_chan_o) < CHANNELS) &&
      pick_onehot_prev_q[sched_chk_chan_o]);

  // A pick is made whenever a channel is eligible once the pool is zeroized,
  // so a head that reaches an idle channel is decided in the next cycle;
  // only a dirty head among the eligible ones may cancel it.
  a_pick_when_eligible :
  assert property (@(posedge clk_i) disable iff (checks_off)
      sched_chk_pick_valid_o |-> (init_done_i && (|pick_eligible)));

  a_pick_unless_dirty :
  assert property (@(posedge clk_i) disable iff (checks_off)
      init_done_i && (|pick_eligible) &&
      ((pick_eligible & fifo_sched_head_dirty_i & ~fifo_sched_head_ecc_err_i) == '0) |->
      sched_chk_pick_valid_o);

  // The candidate was eligible when picked: waiting with a valid head, so no
  // abort, retire or halt could touch it between pick and check.
  a_cand_was_eligible :
  assert property (@(posedge clk_i) disable iff (checks_off)
      sched_chk_valid_o |-> (32'(sched_chk_chan_o) < CHANNELS) &&
      pick_eligible_prev_q[sched_chk_chan_o]);

  // Neither a pop nor a FLUSH moved the candidate's FIFO head between pick
  // and check; with a_cand_is_head the checked fields are the head's own.
  a_cand_not_popped :
  assert property (@(posedge clk_i) disable iff (checks_off)
      sched_chk_valid_o |-> !pop_or_flush_prev_q[sched_chk_chan_o]);

  // A command started in cycle t is active, with its checked ranges, for the
  // check of cycle t+1; a WAIT in cycle t is a reservation in t+1.
  a_start_visible :
  assert property (@(posedge clk_i) disable iff (checks_off) &start_visible);

  a_wait_reserves :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (wait_hit_prev_q & ~chan_reserved_q) == '0);

  // A waiting offer holds still unless its channel aborts meanwhile.
  a_offer_stable :
  assert property (@(posedge clk_i) disable iff (checks_off)
      sched_seq_ctx_valid_o && !seq_sched_ctx_ready_i &&
      !(dp_sched_abort_valid_i && (dp_sched_abort_chan_i == sched_seq_ctx_o.chan)) &&
      !(gs_sched_abort_valid_i && (gs_sched_abort_chan_i == sched_seq_ctx_o.chan)) |=>
      sched_seq_ctx_valid_o && (sched_seq_ctx_o == ctx_prev_q));

  // The two abort sources pulse together only for different channels.
  a_abort_sources_differ :
  assert property (@(posedge clk_i) disable iff (checks_off)
      dp_sched_abort_valid_i && gs_sched_abort_valid_i |->
      (dp_sched_abort_chan_i != gs_sched_abort_chan_i));

  // Flags come only with entries of a running command: an aborted command
  // sets them only for the write units it completed, and those leave the
  // queue before its marker retires it.
  a_flags_while_running :
  assert property (@(posedge clk_i) disable iff (checks_off)
      wq_sched_flag_valid_i |-> (32'(wq_sched_flag_chan_i) < CHANNELS) &&
      ((state_now[wq_sched_flag_chan_i] == CH_ACTIVE) ||
       (state_now[wq_sched_flag_chan_i] == CH_ABORTING)));

  // Every write adds at least one; only a scatter run adds more than one.
  a_write_inc :
  assert property (@(posedge clk_i) disable iff (checks_off)
      wq_sched_write_valid_i && (32'(wq_sched_write_chan_i) < CHANNELS) |->
      (wq_sched_write_inc_i != '0) &&
      ((info_now[wq_sched_write_chan_i].exe == EXE_SCATTER) ||
       (wq_sched_write_inc_i == StepW'(1))));

  // The sequencer reports only channels whose context it holds.
  a_report_in_seq :
  assert property (@(posedge clk_i) disable iff (checks_off)
      seq_sched_rpt_valid_i |-> (32'(seq_sched_rpt_i.chan) < CHANNELS) &&
      in_seq_all[seq_sched_rpt_i.chan]);

  // ---------------------------------------------------------------------------
  // Reservations
  // ---------------------------------------------------------------------------
  a_resv_as_reference :
  assert property (@(posedge clk_i) disable iff (checks_off) chan_reserved_q == resv_ref_q);

  // Live reservations are totally ordered by age, oldest first taken.
  a_resv_age_order :
  assert property (@(posedge clk_i) disable iff (checks_off) age_matrix_match);

  // The checker sees exactly the reservations older than the candidate's.
  a_resv_mask :
  assert property (@(posedge clk_i) disable iff (checks_off)
      sched_chk_valid_o |-> (sched_chk_reserved_o == reserved_mask_ref));

  a_resv_mask_not_cand :
  assert property (@(posedge clk_i) disable iff (checks_off)
      sched_chk_valid_o |-> ((sched_chk_reserved_o & cand_self) == '0));

  // The oldest reservation is checked against running commands only, and so
  // waits only on a running command that conflicts with it.
  a_oldest_no_resv :
  assert property (@(posedge clk_i) disable iff (checks_off)
      verdict_live && cand_oldest |-> (sched_chk_reserved_o == '0));

  a_oldest_waits_on_active :
  assert property (@(posedge clk_i) disable iff (checks_off)
      verdict_live && cand_oldest && (chk_sched_verdict_i == CHK_WAIT) |-> (|active_conflict));

  // A reservation holds the ranges of the command's first WAIT.
  a_resv_ranges :
  assert property (@(posedge clk_i) disable iff (checks_off) &resv_ranges_match);

  c_resv_wait_only :
  cover property (@(posedge clk_i) disable iff (checks_off)
      verdict_live && (chk_sched_verdict_i == CHK_WAIT) && !(|active_conflict));

  c_resv_two :
  cover property (@(posedge clk_i) disable iff (checks_off) !$onehot0(chan_reserved_q));

  c_resv_younger_waits :
  cover property (@(posedge clk_i) disable iff (checks_off)
      verdict_live && cand_reserved_ref && !cand_oldest && (chk_sched_verdict_i == CHK_WAIT));

  c_resv_oldest_starts :
  cover property (@(posedge clk_i) disable iff (checks_off)
      verdict_live && cand_oldest && (chk_sched_verdict_i == CHK_START) &&
      !$onehot0(
      chan_reserved_q
  ));

  // ---------------------------------------------------------------------------
  // Per-channel properties
  // ---------------------------------------------------------------------------
  for (genvar chan_idx = 0; chan_idx < CHANNELS; chan_idx++) begin : gen_chan
    // No two active commands conflict.
    a_no_conflict :
    assert property (@(posedge clk_i) disable iff (checks_off) pair_conflict[chan_idx] == '0);

    // A started command leaves ACTIVE only by an abort or its retirement.
    a_active_holds :
    assert property (@(posedge clk_i) disable iff (checks_off)
        (state_now[chan_idx] == CH_ACTIVE) && !retire_hit[chan_idx] |=>
        (state_now[chan_idx] == CH_ACTIVE) || (state_now[chan_idx] == CH_ABORTING));

    a_aborting_holds :
    assert property (@(posedge clk_i) disable iff (checks_off)
        (state_now[chan_idx] == CH_ABORTING) && !retire_hit[chan_idx] |=>
        (state_now[chan_idx] == CH_ABORTING));

    // A retired command leaves its channel idle or waiting, as its FIFO
    // says (a_waiting_iff_queued).
    a_retire_done :
    assert property (@(posedge clk_i) disable iff (checks_off)
        running[chan_idx] && retire_hit[chan_idx] && !wq_sched_retire_aborted_i |=>
        ((state_now[chan_idx] == CH_IDLE) || (state_now[chan_idx] == CH_WAITING)) &&
        sched_fe_done_o[chan_idx]);

    a_retire_aborted :
    assert property (@(posedge clk_i) disable iff (checks_off)
        running[chan_idx] && retire_hit[chan_idx] && wq_sched_retire_aborted_i |=>
        (state_now[chan_idx] == CH_HALTED) && sched_fe_error_o[chan_idx] &&
        (status_now[chan_idx].err_code == abort_code_ref_q[chan_idx]) &&
        (status_now[chan_idx].err_tag == tag_prev_q[chan_idx]) &&
        (status_now[chan_idx].err_written == written_with_event_prev_q[chan_idx]));

    // A push wakes an idle channel in the cycle its command is visible.
    a_idle_wakes :
    assert property (@(posedge clk_i) disable iff (checks_off)
        (state_now[chan_idx] == CH_IDLE) && fe_sched_push_i[chan_idx] |=>
        (state_now[chan_idx] == CH_WAITING));

    // STATE tells a queued FIFO from an empty one in every cycle: a channel
    // with nothing started, aborting or halted is WAITING exactly while its
    // FIFO holds entries (a head still refilled from the command store
    // counts), never idle with commands queued, never waiting with none.
    a_waiting_iff_queued :
    assert property (@(posedge clk_i) disable iff (checks_off)
        ((state_now[chan_idx] == CH_IDLE) || (state_now[chan_idx] == CH_WAITING)) |->
        ((state_now[chan_idx] == CH_WAITING) == fifo_queued[chan_idx]));

    // A halted channel stays halted until RESUME or FLUSH.
    a_halted_holds :
    assert property (@(posedge clk_i) disable iff (checks_off)
        (state_now[chan_idx] == CH_HALTED) && !fe_sched_resume_i[chan_idx] &&
        !fe_sched_flush_i[chan_idx] |=> (state_now[chan_idx] == CH_HALTED));

    // RESUME or FLUSH leaves the channel idle or waiting, as its FIFO says.
    a_halted_leaves :
    assert property (@(posedge clk_i) disable iff (checks_off)
        (state_now[chan_idx] == CH_HALTED) &&
        (fe_sched_resume_i[chan_idx] || fe_sched_flush_i[chan_idx]) |=>
        ((state_now[chan_idx] == CH_IDLE) || (state_now[chan_idx] == CH_WAITING)));

    a_flush_halted :
    assert property (@(posedge clk_i) disable iff (checks_off)
        sched_fifo_flush_o[chan_idx] |-> (state_now[chan_idx] == CH_HALTED) &&
        fe_sched_flush_i[chan_idx]);

    // The FIFO pops only on a retirement, a rejection or a zero-count start.
    a_pop_cause :
    assert property (@(posedge clk_i) disable iff (checks_off)
        sched_fifo_pop_o[chan_idx] |-> (running[chan_idx] && retire_hit[chan_idx]) ||
        reject_hit[chan_idx] || (start_hit[chan_idx] && chk_sched_zero_i));

    // The context enters the sequencer only through the handshake.
    a_in_seq_by_handshake :
    assert property (@(posedge clk_i) disable iff (checks_off)
        !chan_in_seq_q[chan_idx] && !ctx_hit[chan_idx] |=> !chan_in_seq_q[chan_idx]);

    // A new command never starts while the previous context is out.
    a_start_not_in_seq :
    assert property (@(posedge clk_i) disable iff (checks_off)
        start_hit[chan_idx] |-> !chan_in_seq_q[chan_idx]);

    // The checked candidate is still the channel's FIFO head.
    a_cand_is_head :
    assert property (@(posedge clk_i) disable iff (checks_off)
        verdict_hit[chan_idx] |-> fifo_sched_head_valid_i[chan_idx] &&
        (cand_cmd_q == head_now[chan_idx]) &&
        (sched_chk_ecc_err_o == fifo_sched_head_ecc_err_i[chan_idx]));

    // A start clears the progress, and the running command's fields are its
    // head's (a zero count has left the FIFO by then).
    a_start_saves :
    assert property (@(posedge clk_i) disable iff (checks_off)
        start_hit[chan_idx] |=> (!running[chan_idx] || (info_now[chan_idx] == chk_info_prev_q)) &&
        (status_now[chan_idx].tag == cand_tag_prev_q) &&
        (status_now[chan_idx].next_step == '0) && (status_now[chan_idx].written == '0));

    // A zero count retires at once, leaving the channel idle or waiting for
    // the commands queued behind it; any other start runs.
    a_start_state :
    assert property (@(posedge clk_i) disable iff (checks_off)
        start_hit[chan_idx] |=> (chk_info_prev_q.nsteps == '0) ?
        (((state_now[chan_idx] == CH_IDLE) || (state_now[chan_idx] == CH_WAITING)) &&
         sched_fe_done_o[chan_idx]) : (state_now[chan_idx] == CH_ACTIVE));

    // An uncorrectable operand of the running command aborts it.
    a_abort_taken :
    assert property (@(posedge clk_i) disable iff (checks_off)
        (state_now[chan_idx] == CH_ACTIVE) && abort_hit[chan_idx] && !retire_hit[chan_idx] |=>
        (state_now[chan_idx] == CH_ABORTING));

    // The decoded command holds while it runs.
    a_info_holds :
    assert property (@(posedge clk_i) disable iff (checks_off)
        running[chan_idx] |=> !running[chan_idx] || (info_now[chan_idx] == info_prev_q[chan_idx]));

    a_reject_status :
    assert property (@(posedge clk_i) disable iff (checks_off)
        reject_hit[chan_idx] |=> (state_now[chan_idx] == CH_HALTED) &&
        sched_fe_error_o[chan_idx] && (status_now[chan_idx].err_code == chk_err_prev_q) &&
        (status_now[chan_idx].err_tag == cand_tag_prev_q) &&
        (status_now[chan_idx].err_written == '0));

    // A report of an active channel saves its progress.
    a_report_saved :
    assert property (@(posedge clk_i) disable iff (checks_off)
        rpt_hit[chan_idx] && (state_now[chan_idx] == CH_ACTIVE) |=>
        (status_now[chan_idx].next_step == rpt_next_step_prev_q) &&
        (chan_all_issued_q[chan_idx] == rpt_all_issued_prev_q));

    // The registers written count every write event of the running command.
    a_written_counts :
    assert property (@(posedge clk_i) disable iff (checks_off)
        running[chan_idx] && !retire_hit[chan_idx] |=>
        (status_now[chan_idx].written == written_with_event_prev_q[chan_idx]));

    a_status_state :
    assert property (@(posedge clk_i) disable iff (checks_off)
        status_now[chan_idx].state == state_now[chan_idx]);

    // Sticky flags collect the flags of the running command's entries until
    // CLEAR_FLAGS; a newly set flag is a FLAG event in the next cycle, with
    // the DONE of a retire in the same cycle.
    a_flags_sticky :
    assert property (@(posedge clk_i) disable iff (checks_off)
        1'b1 |=> (status_now[chan_idx].flags == flags_expected_prev_q[chan_idx]));

    a_flag_event :
    assert property (@(posedge clk_i) disable iff (checks_off)
        1'b1 |=> (sched_fe_flag_o[chan_idx] == flag_event_expected_prev_q[chan_idx]));

    a_done_error_exclusive :
    assert property (@(posedge clk_i) disable iff (checks_off)
        !(sched_fe_done_o[chan_idx] && sched_fe_error_o[chan_idx]));

    // A reservation exists only while its channel waits.
    a_resv_waiting :
    assert property (@(posedge clk_i) disable iff (checks_off)
        chan_reserved_q[chan_idx] |-> (state_now[chan_idx] == CH_WAITING));

    c_sched_slice :
    cover property (@(posedge clk_i) disable iff (checks_off) ctx_hit[chan_idx]);
  end

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------
  c_sched_wait :
  cover property (@(posedge clk_i) disable iff (checks_off)
      verdict_live && (chk_sched_verdict_i == CHK_WAIT));

  c_sched_reject :
  cover property (@(posedge clk_i) disable iff (checks_off) |reject_hit);

  c_sched_zero_count :
  cover property (@(posedge clk_i) disable iff (checks_off) (|start_hit) && chk_sched_zero_i);

  c_sched_abort :
  cover property (@(posedge clk_i) disable iff (checks_off)
      dp_sched_abort_valid_i && (32'(dp_sched_abort_chan_i) < CHANNELS) &&
      (state_now[dp_sched_abort_chan_i] == CH_ACTIVE));

  c_sched_abort_gs :
  cover property (@(posedge clk_i) disable iff (checks_off)
      gs_sched_abort_valid_i && (32'(gs_sched_abort_chan_i) < CHANNELS) &&
      (state_now[gs_sched_abort_chan_i] == CH_ACTIVE));

  c_sched_abort_both :
  cover property (@(posedge clk_i) disable iff (checks_off)
      dp_sched_abort_valid_i && gs_sched_abort_valid_i && (|(abort_hit & running)));

  c_sched_flag_event :
  cover property (@(posedge clk_i) disable iff (checks_off) |sched_fe_flag_o);

  c_sched_flag_with_retire :
  cover property (@(posedge clk_i) disable iff (checks_off) |(flag_hit & retire_hit));

  c_sched_flag_with_clear :
  cover property (@(posedge clk_i) disable iff (checks_off) |(flag_hit & fe_sched_clear_flags_i));

  c_sched_write_inc_many :
  cover property (@(posedge clk_i) disable iff (checks_off)
      wq_sched_write_valid_i && (wq_sched_write_inc_i > StepW'(1)));

  c_sched_abort_retire :
  cover property (@(posedge clk_i) disable iff (checks_off)
      |(running & retire_hit) && wq_sched_retire_aborted_i);

  c_sched_resume :
  cover property (@(posedge clk_i) disable iff (checks_off) |resume_hit);

  c_sched_flush :
  cover property (@(posedge clk_i) disable iff (checks_off) |sched_fifo_flush_o);

  c_sched_offer_waits :
  cover property (@(posedge clk_i) disable iff (checks_off)
      sched_seq_ctx_valid_o && !seq_sched_ctx_ready_i);

  c_sched_slice_all :
  cover property (@(posedge clk_i) disable iff (checks_off) &slice_seen_q);

  c_sched_all_active :
  cover property (@(posedge clk_i) disable iff (checks_off) &sched_chk_active_o);


  // ---------------------------------------------------------------------------
  // Twins of the formal properties (scheduler)
  // ---------------------------------------------------------------------------
  // a_one_context and a_offer_eligible twin p_one_slice_per_channel,
  // p_offer_not_in_seq and p_ctx_offer_one_channel; a_in_seq_by_handshake
  // and a_report_in_seq twin p_in_seq_matches; a_no_conflict twins the group
  // checker's p_started_never_stalled. a_twin_slice_round_robin twins
  // p_slice_round_robin: a channel that wants a slice waits for at most
  // CHANNELS - 1 other slices (a two-copy upset of the slice pointer, a fault
  // test outside the single-upset model, may break it). a_waiting_iff_queued
  // twins p_waiting_iff_queued. The start-pick and offer bounds of the
  // no-hang argument have no twin here.
  logic [3:0] twin_slice_wait_q[CHANNELS];

  for (genvar chan_idx = 0; chan_idx < CHANNELS; chan_idx++) begin : gen_twin_rr
    logic wants_slice;
    assign wants_slice = (state_now[chan_idx] == CH_ACTIVE) && !chan_in_seq_q[chan_idx] &&
        !chan_all_issued_q[chan_idx];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        twin_slice_wait_q[chan_idx] <= '0;
      end else if (!wants_slice || ctx_hit[chan_idx]) begin
        twin_slice_wait_q[chan_idx] <= '0;
      end else if (ctx_handshake) begin
        twin_slice_wait_q[chan_idx] <= twin_slice_wait_q[chan_idx] + 4'd1;
      end
    end

    a_twin_slice_round_robin :
    assert property (@(posedge clk_i) disable iff (checks_off)
        twin_slice_wait_q[chan_idx] <= 4'(CHANNELS - 1));
  end

  // ---------------------------------------------------------------------------
  // End of the twins of the formal properties
  // ---------------------------------------------------------------------------

endmodule

bind iv_scheduler iv_scheduler_checker #(.CHANNELS(CHANNELS)) u_iv_scheduler_checker (.*);
