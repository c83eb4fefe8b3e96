// Gather/scatter unit invariants: request and entry handshakes, credits and
// entries, slice ends and budgets, queue bounds, read ranges, and no merge
// read of a word the unit has a committed write for still in its pipeline.
module iv_gs_unit_checker
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS   = 8,
    parameter int unsigned SLICE      = 16,
    parameter int unsigned IDX_DEPTH  = 8,
    parameter int unsigned SRC_DEPTH  = 7,
    parameter int unsigned RSP_DEPTH  = 5,
    parameter int unsigned DESC_DEPTH = 6,
    parameter int unsigned BUDGET_W   = 10
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 seq_gs_start_i,
    input logic      [               ChanW-1:0] seq_gs_chan_i,
    input logic      [               StepW-1:0] seq_gs_next_step_i,
    input logic                                 seq_gs_run_i,
    input logic                                 seq_gs_pre_live_i,
    input logic                                 seq_gs_credit_avail_i,
    input logic                                 gs_seq_credit_take_o,
    input logic                                 fe_gs_win_req_i,
    input logic                                 gs_seq_done_o,
    input logic      [               StepW-1:0] gs_seq_next_step_o,
    input logic                                 gs_seq_all_issued_o,
    input logic      [         MaxChannels-1:0] sched_gs_abort_i,
    input logic                                 gs_arb_valid_o,
    input pool_req_t                            gs_arb_req_o,
    input logic                                 arb_gs_grant_i,
    input pool_rsp_t                            pool_gs_rsp_i,
    input logic                                 gs_wq_valid_o,
    input wq_entry_t                            gs_wq_entry_o,
    input logic                                 wq_gs_ready_i,
    input logic                                 gs_sched_abort_valid_o,
    input logic      [               ChanW-1:0] gs_sched_abort_chan_o,
    input err_e                                 gs_sched_abort_code_o,
    // Internal state and decisions
    input logic      [               ChanW-1:0] ctx_chan,
    input logic                                 ctx_gather,
    input logic                                 ctx_ew16,
    input logic      [             ScalarW-1:0] ctx_scalar,
    input logic      [            RegAddrW-1:0] ctx_vd_head,
    input logic      [            RegAddrW-1:0] ctx_vs1_head,
    input logic      [            RegAddrW-1:0] ctx_vs2_head,
    input logic      [               StepW-1:0] ctx_nsteps,
    input logic      [            LaneCntW-1:0] ctx_last_lanes,
    input logic                                 slice_active,
    input logic                                 slice_dead,
    input logic      [            BUDGET_W-1:0] budget_full,
    input logic                                 rollover,
    input logic                                 commit,
    input logic                                 commit_write,
    input logic      [            RegAddrW-1:0] commit_addr,
    input logic                                 req_load,
    input logic                                 req_free,
    input logic                                 fetch_can,
    input logic                                 fetch_load,
    input logic                                 back_load,
    input logic                                 walk_first,
    input logic      [            RegAddrW-1:0] req_load_addr,
    input opnd_e                                req_load_opnd,
    input logic      [         MaxChannels-1:0] aborted,
    input logic      [ $clog2(IDX_DEPTH+1)-1:0] idx_count,
    input logic      [ $clog2(IDX_DEPTH+1)-1:0] idx_resv,
    input logic                                 idx_push,
    input logic                                 idx_pop,
    input logic      [ $clog2(SRC_DEPTH+1)-1:0] src_count,
    input logic      [ $clog2(SRC_DEPTH+1)-1:0] src_resv,
    input logic                                 src_push,
    input logic                                 src_pop,
    input logic      [ $clog2(RSP_DEPTH+1)-1:0] rsp_count,
    input logic      [ $clog2(RSP_DEPTH+1)-1:0] back_count,
    input logic                                 rsp_push,
    input logic                                 rsp_pop,
    input logic      [$clog2(DESC_DEPTH+1)-1:0] desc_count,
    input logic                                 desc_push,
    input logic                                 desc_pop,
    input logic                                 out_valid
);

  localparam int unsigned IdxCntW = $clog2(IDX_DEPTH + 1);
  localparam int unsigned SrcCntW = $clog2(SRC_DEPTH + 1);
  localparam int unsigned RspCntW = $clog2(RSP_DEPTH + 1);
  localparam int unsigned DescCntW = $clog2(DESC_DEPTH + 1);
  // Units from commit to their push: each holds a credit.
  localparam int unsigned TrackDepth = 16;
  localparam int unsigned TrackW = $clog2(TrackDepth);

  logic checks_off;
  logic armed_unused;

  // Checks run once a clock edge has seen the reset.
  iv_sva_arm u_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .armed_o     (armed_unused),
      .checks_off_o(checks_off)
  );

  logic req_dead;
  logic push;
  assign req_dead = !seq_gs_run_i || aborted[gs_arb_req_o.tag.chan] ||
      sched_gs_abort_i[gs_arb_req_o.tag.chan];
  assign push = gs_wq_valid_o && wq_gs_ready_i;

  // ---------------------------------------------------------------------------
  // Port request
  // ---------------------------------------------------------------------------
  logic run_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_past_q <= 1'b0;
    end else begin
      run_past_q <= seq_gs_run_i;
    end
  end

  a_request_stable :
  assert property (@(posedge clk_i) disable iff (checks_off)
      gs_arb_valid_o && !arb_gs_grant_i && !req_dead |=> gs_arb_valid_o && $stable(
      gs_arb_req_o
  ));

  a_request_withdrawn :
  assert property (@(posedge clk_i) disable iff (checks_off)
      gs_arb_valid_o && !arb_gs_grant_i && req_dead |=> !gs_arb_valid_o);

  // A request may stand in the first cycle run is low (it is withdrawn in the
  // next), never later.
  a_no_request_without_run :
  assert property (@(posedge clk_i) disable iff (checks_off)
      gs_arb_valid_o && !seq_gs_run_i |-> run_past_q);

  a_reads_only :
  assert property (@(posedge clk_i) disable iff (checks_off)
      gs_arb_valid_o |-> !gs_arb_req_o.we && (gs_arb_req_o.wdata == '0));

  a_grant_needs_request :
  assert property (@(posedge clk_i) disable iff (checks_off) arb_gs_grant_i |-> gs_arb_valid_o);

  // ---------------------------------------------------------------------------
  // Read ranges: the command's range for the operand (gather vs1 and scatter
  // vd: s elements)
  // ---------------------------------------------------------------------------
  logic [ScalarW:0] elems;
  logic [ScalarW:0] s_regs;
  logic [ScalarW:0] idx_regs;
  logic [ScalarW:0] lanes;
  logic [ScalarW:0] rel_addr;
  logic [ScalarW:0] span;
  logic [RegAddrW-1:0] head;

  assign lanes = ctx_ew16 ? (ScalarW + 1)'(4) : (ScalarW + 1)'(8);
  assign elems = ((ScalarW + 1)'(ctx_nsteps) - 1) * lanes + (ScalarW + 1)'(ctx_last_lanes);
  assign idx_regs = (elems + 3) / 4;
  assign s_regs = ((ScalarW + 1)'(ctx_scalar) + lanes - 1) / lanes;

  always_comb begin
    unique case (gs_arb_req_o.tag.opnd)
      OPND_VS2: begin
        head = ctx_vs2_head;
        span = idx_regs;
      end
      OPND_VS1: begin
        head = ctx_vs1_head;
        span = ctx_gather ? s_regs : (ScalarW + 1)'(ctx_nsteps);
      end
      default: begin
        head = ctx_vd_head;
        span = ctx_gather ? (ScalarW + 1)'(ctx_nsteps) : s_regs;
      end
    endcase
  end

  assign rel_addr = (ScalarW + 1)'(gs_arb_req_o.addr) - (ScalarW + 1)'(head);

  a_read_in_range :
  assert property (@(posedge clk_i) disable iff (checks_off)
      gs_arb_valid_o |-> (gs_arb_req_o.addr >= head) && (rel_addr < span) &&
      (gs_arb_req_o.tag.chan == ctx_chan) && (gs_arb_req_o.tag.opnd != 2'd3));

  // A gather reads an old destination word only for a partial last register.
  a_gather_tail_only :
  assert property (@(posedge clk_i) disable iff (checks_off)
      gs_arb_valid_o && ctx_gather && (gs_arb_req_o.tag.opnd == OPND_VD) |->
      (gs_arb_req_o.addr == ctx_vd_head + RegAddrW'(ctx_nsteps) - RegAddrW'(1)) &&
      (ctx_last_lanes < (ctx_ew16 ? LaneCntW'(4) : LaneCntW'(8))));

  // ---------------------------------------------------------------------------
  // Credits and entries
  // ---------------------------------------------------------------------------
  logic [4:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + 5'(gs_seq_credit_take_o) - 5'(push);
    end
  end

  // Twin of p_take_needs_credit.
  a_credit_when_avail :
  assert property (@(posedge clk_i) disable iff (checks_off)
      gs_seq_credit_take_o |-> seq_gs_credit_avail_i && seq_gs_run_i && !gs_seq_done_o);

  // The bus bound's premise: no write unit commits, so nothing refills the
  // write queue, while a pool window request stands (twin of
  // p_no_take_while_window_req).
  a_no_take_while_window_req :
  assert property (@(posedge clk_i) disable iff (checks_off)
      gs_seq_credit_take_o |-> !fe_gs_win_req_i);

  a_credit_is_commit :
  assert property (@(posedge clk_i) disable iff (checks_off) gs_seq_credit_take_o == commit);

  // Every credit taken gives one entry: at most the sequencer's credits are in
  // flight between commit and push, and none once the pipeline is empty.
  a_entries_bounded :
  assert property (@(posedge clk_i) disable iff (checks_off) owed_q <= 5'(WqDepth));

  a_push_owed :
  assert property (@(posedge clk_i) disable iff (checks_off) push |-> (owed_q != '0));

  a_entries_drained :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (desc_count == '0) && !out_valid |-> (owed_q == '0));

  // The entry comes from the output register; a unit turned into the marker
  // there is offered a cycle after its load.
  a_entry_from_flop :
  assert property (@(posedge clk_i) disable iff (checks_off) gs_wq_valid_o |-> out_valid);

  a_entry_stable :

  assert property (@(posedge clk_i) disable iff (checks_off)
      gs_wq_valid_o && !wq_gs_ready_i |=> gs_wq_valid_o && $stable(
      gs_wq_entry_o
  ));

  a_entry_codeword :
  assert property (@(posedge clk_i) disable iff (checks_off)
      gs_wq_valid_o && gs_wq_entry_o.write |-> !gs_wq_entry_o.aborted &&
      (gs_wq_entry_o.codeword[CodeW-1:DataW] == iv_pkg_check(
      gs_wq_entry_o.codeword[DataW-1:0]
  )));

  function automatic logic [CheckW-1:0] iv_pkg_check(input logic [DataW-1:0] data);
    logic [CheckW-1:0] check;
    check = '0;
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      if (data[bit_index]) begin
        check = check ^ HsiaoColumns[bit_index];
      end
    end
    return check;
  endfunction

  // ---------------------------------------------------------------------------
  // Slices: done while running, one per start, within the budget
  // ---------------------------------------------------------------------------
  // Wide enough for a whole command alone: 1024 registers of 19 slots, a
  // fresh budget every SLICE-sized one.
  logic        in_slice_q;
  logic [15:0] slots_q;
  logic [15:0] slots_now;
  logic [11:0] epochs_q;
  logic [23:0] allowed;

  assign slots_now = slots_q + 16'(arb_gs_grant_i) + 16'(commit && commit_write);
  assign allowed   = 24'(epochs_q) * 24'(budget_full);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_slice_q <= 1'b0;
      slots_q    <= '0;
      epochs_q   <= '0;
    end else begin
      if (seq_gs_start_i) begin
        in_slice_q <= 1'b1;
        slots_q    <= '0;
        epochs_q   <= 12'd1;
      end else begin
        if (gs_seq_done_o || !seq_gs_run_i) begin
          in_slice_q <= 1'b0;
        end
        slots_q  <= slots_now;
        epochs_q <= epochs_q + 12'(rollover && (epochs_q != '1));
      end
    end
  end

  a_done_while_running :
  assert property (@(posedge clk_i) disable iff (checks_off)
      gs_seq_done_o |-> seq_gs_run_i && in_slice_q && slice_active && !gs_arb_valid_o);

  a_done_then_idle :
  assert property (@(posedge clk_i) disable iff (checks_off) gs_seq_done_o |=> !gs_seq_done_o);

  a_done_progress :
  assert property (@(posedge clk_i) disable iff (checks_off)
      gs_seq_done_o |-> (gs_seq_next_step_o <= ctx_nsteps) &&
      (gs_seq_all_issued_o == (gs_seq_next_step_o == ctx_nsteps)) &&
      (gs_seq_all_issued_o || seq_gs_pre_live_i));

  a_start_when_free :
  assert property (@(posedge clk_i) disable iff (checks_off) seq_gs_start_i |-> !slice_active);

  // Slots (reads granted and writes committed) of a slice never pass its
  // budgets: one, plus one for every fresh budget started without a preload.
  a_slice_budget :
  assert property (@(posedge clk_i) disable iff (checks_off)
            in_slice_q |-> 24'(slots_now) <= allowed);


  // Nothing is issued for a slice whose walk met a poisoned word, nor for a
  // channel whose abort was reported (a poisoned index steers no request).
  a_no_issue_after_poison :
  assert property (@(posedge clk_i) disable iff (checks_off)
            req_load && !seq_gs_start_i |-> slice_active && !slice_dead && !aborted[ctx_chan] &&
      seq_gs_run_i);


  // The request register is never left empty for a front read that could be
  // loaded: it waits only for a back read that goes first. One read is loaded
  // a cycle, and only into a free register.
  a_front_read_not_held :
  assert property (@(posedge clk_i) disable iff (checks_off)
      req_free && fetch_can && !seq_gs_start_i |-> fetch_load || (back_load && walk_first));

  a_one_read_a_cycle :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !(fetch_load && back_load) && (!back_load || req_free) && (!fetch_load || req_free));

  a_no_commit_outside_slice :
  assert property (@(posedge clk_i) disable iff (checks_off)
      commit |-> slice_active && seq_gs_run_i);

  // ---------------------------------------------------------------------------
  // Queues: nothing pushed into a full queue, responses never overflow
  // ---------------------------------------------------------------------------
  a_idx_no_overflow :
  assert property (@(posedge clk_i) disable iff (checks_off)
      ((IdxCntW + 1)'(idx_count) + (IdxCntW + 1)'(idx_resv) <= (IdxCntW + 1)'(IDX_DEPTH)) &&
      !(idx_push && !idx_pop && (idx_count == IdxCntW'(IDX_DEPTH))) &&
      !(idx_pop && (idx_count == '0)));

  a_src_no_overflow :
  assert property (@(posedge clk_i) disable iff (checks_off)
      ((SrcCntW + 1)'(src_count) + (SrcCntW + 1)'(src_resv) <= (SrcCntW + 1)'(SRC_DEPTH)) &&
      !(src_push && !src_pop && (src_count == SrcCntW'(SRC_DEPTH))) &&
      !(src_pop && (src_count == '0)));

  // Back reads are counted from their load to the assembly, so the response
  // queue can never overflow.
  a_rsp_no_overflow :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (back_count <= RspCntW'(RSP_DEPTH)) && (rsp_count <= back_count) &&
      !(rsp_push && !rsp_pop && (rsp_count == RspCntW'(RSP_DEPTH))) &&
      !(rsp_pop && (rsp_count == '0)));

  a_desc_no_overflow :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !(desc_push && !desc_pop && (desc_count == DescCntW'(DESC_DEPTH))) &&
      !(desc_pop && (desc_count == '0)));

  // ---------------------------------------------------------------------------
  // Aborts: one report per aborted command, with its marker entry
  // ---------------------------------------------------------------------------
  logic [MaxChannels-1:0] reported_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reported_q <= '0;
    end else begin
      for (int unsigned chan_index = 0; chan_index < MaxChannels; chan_index++) begin
        if (gs_sched_abort_valid_o && (gs_sched_abort_chan_o == ChanW'(chan_index))) begin
          reported_q[chan_index] <= 1'b1;
        end else if (seq_gs_start_i && (seq_gs_next_step_i == '0) &&
                     (seq_gs_chan_i == ChanW'(chan_index))) begin
          reported_q[chan_index] <= 1'b0;
        end
      end
    end
  end

  a_one_abort_per_command :
  assert property (@(posedge clk_i) disable iff (checks_off)
      gs_sched_abort_valid_o |-> !reported_q[gs_sched_abort_chan_o]);

  a_abort_with_marker :
  assert property (@(posedge clk_i) disable iff (checks_off)
      gs_sched_abort_valid_o |-> gs_wq_valid_o && !gs_wq_entry_o.write && gs_wq_entry_o.last &&
      gs_wq_entry_o.aborted && (gs_wq_entry_o.chan == gs_sched_abort_chan_o));

  a_abort_code :
  assert property (@(posedge clk_i) disable iff (checks_off)
      gs_sched_abort_valid_o |-> (gs_sched_abort_code_o == ERR_UNCORRECTABLE) ||
      (gs_sched_abort_code_o == ERR_GS_PARITY));

  a_marker_reported :
  assert property (@(posedge clk_i) disable iff (checks_off)
      gs_wq_valid_o && gs_wq_entry_o.aborted |-> gs_wq_entry_o.last && !gs_wq_entry_o.write);

  // ---------------------------------------------------------------------------
  // Merge reads: every committed write of the unit is tracked until its entry
  // leaves the output register; a merge read granted meanwhile must not name
  // the word of an older tracked write of the same channel.
  // ---------------------------------------------------------------------------
  logic [   TrackW:0] commit_cnt_q;
  logic [   TrackW:0] push_cnt_q;
  logic [   TrackW:0] rd_boundary_q;
  logic [RegAddrW-1:0] track_addr_q [TrackDepth];
  logic [   ChanW-1:0] track_chan_q [TrackDepth];
  logic [TrackDepth-1:0] track_write_q;
  logic [TrackDepth-1:0] hazard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_cnt_q  <= '0;
      push_cnt_q    <= '0;
      track_write_q <= '0;
    end else begin
      commit_cnt_q <= commit_cnt_q + (TrackW + 1)'(commit);
      push_cnt_q   <= push_cnt_q + (TrackW + 1)'(push);
      if (commit) begin
        track_write_q[commit_cnt_q[TrackW-1:0]] <= commit_write;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit) begin
      track_addr_q[commit_cnt_q[TrackW-1:0]] <= commit_addr;
      track_chan_q[commit_cnt_q[TrackW-1:0]] <= ctx_chan;
    end
    // The units older than a merge read: those committed before the cycle it
    // was loaded (a scatter run commits in the cycle of its own merge read).
    if (req_load) begin
      rd_boundary_q <= commit_cnt_q;
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < TrackDepth; slot++) begin
      logic [TrackW:0] age;
      logic [TrackW:0] seq;
      // Sequence number of the slot's entry in the window [push, boundary).
      age = rd_boundary_q - push_cnt_q;
      // Older units all pushed: nothing to compare.
      if (age[TrackW]) begin
        age = '0;
      end
      seq = (TrackW + 1)'(slot) - (TrackW + 1)'(push_cnt_q[TrackW-1:0]);
      seq = {1'b0, seq[TrackW-1:0]};
      hazard[slot] = (seq < age) && track_write_q[slot] &&
          (track_addr_q[slot] == gs_arb_req_o.addr) &&
          (track_chan_q[slot] == gs_arb_req_o.tag.chan);
    end
  end

  a_tracked_bounded :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (commit_cnt_q - push_cnt_q) <= (TrackW + 1)'(WqDepth));

  a_no_merge_read_hazard :
  assert property (@(posedge clk_i) disable iff (checks_off)
      gs_arb_valid_o && arb_gs_grant_i && (gs_arb_req_o.tag.opnd == OPND_VD) |-> (hazard == '0));

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------
  c_gs_rollover :
  cover property (@(posedge clk_i) disable iff (checks_off) rollover);

  c_gs_slice_end :
  cover property (@(posedge clk_i) disable iff (checks_off) gs_seq_done_o && !gs_seq_all_issued_o);

  c_gs_withdraw :
  cover property (@(posedge clk_i) disable iff (checks_off)
      gs_arb_valid_o && !arb_gs_grant_i && req_dead);

  c_gs_merge_read :
  cover property (@(posedge clk_i) disable iff (checks_off)
      gs_arb_valid_o && arb_gs_grant_i && !ctx_gather && (gs_arb_req_o.tag.opnd == OPND_VD));

  c_gs_abort :
  cover property (@(posedge clk_i) disable iff (checks_off) gs_sched_abort_valid_o);

  // The walk's back read taking the register ahead of a waiting front read.
  c_gs_walk_first :
  cover property (@(posedge clk_i) disable iff (checks_off) back_load && fetch_can && walk_first);

  c_gs_rsp_queued :
  cover property (@(posedge clk_i) disable iff (checks_off) rsp_count > RspCntW'(2));

  // Fields the checks above do not look at.
  logic unused_fields;
  assign unused_fields = ^{pool_gs_rsp_i, req_load_addr, req_load_opnd, CHANNELS, SLICE};

endmodule

bind iv_gs_unit iv_gs_unit_checker #(
    .CHANNELS  (CHANNELS),
    .SLICE     (SLICE),
    .IDX_DEPTH (IdxDepth),
    .SRC_DEPTH (SrcDepth),
    .RSP_DEPTH (RspDepth),
    .DESC_DEPTH(DescDepth),
    .BUDGET_W  (BudgetW)
) u_iv_gs_unit_checker (

    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .seq_gs_start_i        (seq_gs_start_i),
    .seq_gs_chan_i         (seq_gs_chan_i),
    .seq_gs_next_step_i    (seq_gs_next_step_i),
    .seq_gs_run_i          (seq_gs_run_i),
    .seq_gs_pre_live_i     (seq_gs_pre_live_i),
    .seq_gs_credit_avail_i (seq_gs_credit_avail_i),
    .gs_seq_credit_take_o  (gs_seq_credit_take_o),
    .fe_gs_win_req_i       (fe_gs_win_req_i),
    .gs_seq_done_o         (gs_seq_done_o),
    .gs_seq_next_step_o    (gs_seq_next_step_o),
    .gs_seq_all_issued_o   (gs_seq_all_issued_o),
    .sched_gs_abort_i      (sched_gs_abort_i),
    .gs_arb_valid_o        (gs_arb_valid_o),
    .gs_arb_req_o          (gs_arb_req_o),
    .arb_gs_grant_i        (arb_gs_grant_i),
    .pool_gs_rsp_i         (pool_gs_rsp_i),
    .gs_wq_valid_o         (gs_wq_valid_o),
    .gs_wq_entry_o         (gs_wq_entry_o),
    .wq_gs_ready_i         (wq_gs_ready_i),
    .gs_sched_abort_valid_o(gs_sched_abort_valid_o),
    .gs_sched_abort_chan_o (gs_sched_abort_chan_o),
    .gs_sched_abort_code_o (gs_sched_abort_code_o),
    .ctx_chan              (ctx_q.chan),
    .ctx_gather            (ctx_q.gather),
    .ctx_ew16              (ctx_q.ew16),
    .ctx_scalar            (ScalarW'({ctx_q.scalar_big, ctx_q.scalar})),
    .ctx_vd_head           (ctx_q.vd_head),
    .ctx_vs1_head          (ctx_q.vs1_head),
    .ctx_vs2_head          (ctx_q.vs2_head),
    .ctx_nsteps            (ctx_q.nsteps),
    .ctx_last_lanes        (ctx_q.last_lanes),
    .slice_active          (slice_q.active),
    .slice_dead            (slice_q.dead),

    .budget_full  (budget_full),
    .rollover     (rollover),
    .commit       (walk_commit),
    .commit_write (desc_new_ctl.write),
    .commit_addr  (RegAddrW'(desc_new_ctl.addr)),
    .req_load     (req_load),
    .req_free     (req_free),
    .fetch_can    (fetch_can),
    .fetch_load   (fetch_load),
    .back_load    (back_load),
    .walk_first   (walk_first),
    .req_load_addr(req_d.addr),
    .req_load_opnd(req_d.tag.opnd),
    .aborted      (aborted_q),
    .idx_count    (idx_cnt),
    .idx_resv     (idx_resv_q),
    .idx_push     (idx_push),
    .idx_pop      (idx_pop),
    .src_count    (src_cnt),
    .src_resv     (src_resv_q),
    .src_push     (src_push),
    .src_pop      (src_pop),
    .rsp_count    (rsp_cnt),
    .back_count   (back_cnt_q),
    .rsp_push     (rsp_q_push),
    .rsp_pop      (rsp_q_pop),
    .desc_count   (desc_cnt),
    .desc_push    (desc_push),
    .desc_pop     (a_fire),
    .out_valid    (out_valid_q)
);
