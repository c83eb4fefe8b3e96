// Access sequencer: turns the current slice context into the command read
// stream (VS1, VS2, VD per step), one request register towards the pool port,
// write-queue credits per step, slice switching to a preloaded context, aborts.
module iv_access_seq
  import iv_pkg::*;
#(
    parameter int unsigned SLICE = 16
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Scheduler: slice contexts in, progress reports out
    input  logic                         sched_seq_ctx_valid_i,
    input  slice_ctx_t                   sched_seq_ctx_i,
    output logic                         seq_sched_ctx_ready_o,
    output logic                         seq_sched_rpt_valid_o,
    output slice_rpt_t                   seq_sched_rpt_o,
    input  logic       [MaxChannels-1:0] sched_seq_abort_i,
    // Pool port
    output logic                         seq_arb_valid_o,
    output pool_req_t                    seq_arb_req_o,
    input  logic                         arb_seq_grant_i,
    // Write queue: an entry left
    input  logic                         wq_seq_credit_i,
    // Observation: channel of the current slice
    output logic                         seq_obs_valid_o,
    output logic       [      ChanW-1:0] seq_obs_chan_o
);

  if (SLICE < 1) begin : gen_bad_slice
    $error("iv_access_seq: SLICE must be at least 1");
  end

  localparam int unsigned SliceW = (SLICE > 1) ? $clog2(SLICE) : 1;
  localparam logic [SliceW-1:0] SliceLast = SliceW'(SLICE - 1);
  localparam int unsigned CreditW = $clog2(WqDepth + 1);
  localparam logic [LaneCntW-1:0] Lanes8 = LaneCntW'(DataW / 8);
  localparam logic [LaneCntW-1:0] Lanes16 = LaneCntW'(DataW / 16);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // Current context: next_step is the step being issued, cur_phase_q the
  // operand of its next read.
  logic                      cur_valid_q;
  slice_ctx_t                cur_ctx_q;
  opnd_e                     cur_phase_q;
  logic       [  SliceW-1:0] slice_cnt_q;  // steps finished in this slice

  logic                      pre_valid_q;
  slice_ctx_t                pre_ctx_q;

  logic                      req_valid_q;
  pool_req_t                 req_q;

  logic       [ CreditW-1:0] credit_q;

  // The one step whose first read is loaded but whose step_end read is not
  // yet granted: an abort gives its credit back.
  logic                      open_q;
  logic       [   ChanW-1:0] open_chan_q;

  logic                      rpt_valid_q;
  slice_rpt_t                rpt_q;

  // ---------------------------------------------------------------------------
  // Next read of the current context
  // ---------------------------------------------------------------------------
  cmd_info_t                 cur_info;
  logic       [   StepW-1:0] cur_step;
  logic                      need_vs2;
  logic                      need_vd;
  logic                      last_step;
  logic                      elementwise;
  logic                      tail_partial;
  logic                      rd_step_end;
  opnd_e                     rd_next_phase;
  logic       [RegAddrW-1:0] rd_head;
  pool_req_t                 rd_req;

  assign cur_info = cur_ctx_q.info;
  assign cur_step = cur_ctx_q.next_step;

  assign need_vs2 = !cur_info.scalar_form && (cur_info.vs1_head != cur_info.vs2_head);
  assign last_step = (cur_step == (cur_info.nsteps - StepW'(1)));
  assign elementwise = (cur_info.exe == EXE_ADD) || (cur_info.exe == EXE_SUB) ||
      (cur_info.exe == EXE_MUL) || (cur_info.exe == EXE_AXPY);
  assign tail_partial = cur_info.ew16 ? (cur_info.last_lanes < Lanes16) :
      (cur_info.last_lanes < Lanes8);
  // The old destination word is read only where the merge needs it.
  assign need_vd = elementwise && tail_partial && last_step;

  always_comb begin
    unique case (cur_phase_q)
      OPND_VS2: begin
        rd_head       = cur_info.vs2_head;
        rd_step_end   = !need_vd;
        rd_next_phase = OPND_VD;
      end
      OPND_VD: begin
        rd_head       = cur_info.vd_head;
        rd_step_end   = 1'b1;
        rd_next_phase = OPND_VS1;
      end
      default: begin
        rd_head       = cur_info.vs1_head;
        rd_step_end   = !need_vs2 && !need_vd;
        rd_next_phase = need_vs2 ? OPND_VS2 : OPND_VD;
      end
    endcase
  end

  always_comb begin
    rd_req = '0;
    rd_req.we = 1'b0;
    rd_req.addr = rd_head + RegAddrW'(cur_step);
    rd_req.tag.chan = cur_ctx_q.chan;
    rd_req.tag.opnd = cur_phase_q;
    rd_req.tag.dest     = (cur_info.exe == EXE_DOT) ? cur_info.vd_head :
        cur_info.vd_head + RegAddrW'(cur_step);
    rd_req.tag.first = (cur_step == '0);
    rd_req.tag.last = last_step;
    rd_req.tag.step_end = rd_step_end;
  end

  // ---------------------------------------------------------------------------
  // Issue, slice end, switch, abort
  // ---------------------------------------------------------------------------
  logic abort_cur;
  logic abort_pre;
  logic abort_req;
  logic abort_open;
  logic credit_free;
  logic req_load_en;
  logic rd_avail;
  logic rd_load;
  logic step_take;
  logic step_done;
  logic all_issued;
  logic slice_full;
  logic pre_live;
  logic cur_switch;
  logic cur_leave;
  logic cur_free;
  logic pre_drop;
  logic pre_move;
  logic ctx_accept;
  logic ctx_direct;
  logic ctx_to_pre;
  logic cur_load;
  logic step_commit;
  logic credit_refund;

  // An abort stays in force one cycle past the scheduler's level, so a preload
  // whose drop waits a cycle for the report slot goes even if the command has
  // retired meanwhile.
  logic [MaxChannels-1:0] abort_hold_q;
  logic [MaxChannels-1:0] abort_chan;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_hold_q <= '0;
    end else begin
      abort_hold_q <= sched_seq_abort_i;
    end
  end

  assign abort_chan = sched_seq_abort_i | abort_hold_q;

  assign abort_cur = cur_valid_q && abort_chan[cur_ctx_q.chan];
  assign abort_pre = pre_valid_q && abort_chan[pre_ctx_q.chan];
  assign abort_req = req_valid_q && abort_chan[req_q.tag.chan];
  assign abort_open = open_q && abort_chan[open_chan_q];

  // A step starts only with a free credit; its later reads need none.
  assign credit_free = (credit_q != '0);
  assign req_load_en = !req_valid_q || arb_seq_grant_i;
  assign rd_avail = cur_valid_q && !abort_cur && ((cur_phase_q != OPND_VS1) || credit_free);
  assign rd_load = req_load_en && rd_avail;
  assign step_take = rd_load && (cur_phase_q == OPND_VS1);
  assign step_done = rd_load && rd_step_end;
  assign all_issued = step_done && last_step;
  assign slice_full = (slice_cnt_q == SliceLast);

  // At a slice end with steps left, switch only to a preload that will run;
  // without one the channel keeps the port for a fresh slice.
  assign pre_live = pre_valid_q && !abort_pre;
  assign cur_switch = step_done && !last_step && slice_full && pre_live;
  assign cur_leave = all_issued || cur_switch || abort_cur;
  assign cur_free = !cur_valid_q || cur_leave;

  // One report a cycle: a leaving current context goes first, an aborted
  // preload waits a cycle (or is dropped from the current slot next cycle).
  assign pre_drop = abort_pre && !cur_leave;
  assign pre_move = pre_valid_q && !pre_drop && cur_free;

  assign ctx_accept = sched_seq_ctx_valid_i && !pre_valid_q;
  assign ctx_direct = ctx_accept && cur_free;
  assign ctx_to_pre = ctx_accept && !cur_free;
  assign cur_load = pre_move || ctx_direct;

  // ---------------------------------------------------------------------------
  // Context registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else if (cur_load || cur_leave) begin
      cur_valid_q <= cur_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cur_load) begin
      cur_ctx_q <= pre_move ? pre_ctx_q : sched_seq_ctx_i;
    end else if (step_done) begin
      cur_ctx_q.next_step <= cur_step + StepW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_phase_q <= OPND_VS1;
    end else if (cur_load || step_done) begin
      cur_phase_q <= OPND_VS1;
    end else if (rd_load) begin
      cur_phase_q <= rd_next_phase;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_cnt_q <= '0;
    end else if (cur_load) begin
      slice_cnt_q <= '0;
    end else if (step_done) begin
      slice_cnt_q <= slice_full ? '0 : slice_cnt_q + SliceW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_valid_q <= 1'b0;
    end else if (ctx_to_pre || pre_move || pre_drop) begin
      pre_valid_q <= ctx_to_pre;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctx_to_pre) begin
      pre_ctx_q <= sched_seq_ctx_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Request register: loaded when empty or granted; an aborted request that
  // was not granted leaves it empty for a cycle.
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (req_load_en) begin
      req_valid_q <= rd_load;
    end else if (abort_req) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_load) begin
      req_q <= rd_req;
    end
  end

  assign seq_arb_valid_o = req_valid_q;
  assign seq_arb_req_o = req_q;

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  assign step_commit = req_valid_q && arb_seq_grant_i && req_q.tag.step_end;
  assign credit_refund = abort_open && !step_commit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(WqDepth);
    end else if (step_take || wq_seq_credit_i || credit_refund) begin
      credit_q <= credit_q - CreditW'(step_take) + CreditW'(wq_seq_credit_i) +
          CreditW'(credit_refund);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (step_take || step_commit || credit_refund) begin
      open_q <= step_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_take) begin
      open_chan_q <= cur_ctx_q.chan;
    end
  end

  // ---------------------------------------------------------------------------
  // Reports
  // ---------------------------------------------------------------------------
  slice_rpt_t rpt_d;

  always_comb begin
    if (cur_leave) begin
      rpt_d.chan       = cur_ctx_q.chan;
      rpt_d.next_step  = abort_cur ? cur_step : cur_step + StepW'(1);
      rpt_d.all_issued = all_issued;
    end else begin
      rpt_d.chan       = pre_ctx_q.chan;
      rpt_d.next_step  = pre_ctx_q.next_step;
      rpt_d.all_issued = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_valid_q <= 1'b0;
    end else begin
      rpt_valid_q <= cur_leave || pre_drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cur_leave || pre_drop) begin
      rpt_q <= rpt_d;
    end
  end

  assign seq_sched_ctx_ready_o = !pre_valid_q;
  assign seq_sched_rpt_valid_o = rpt_valid_q;
  assign seq_sched_rpt_o       = rpt_q;
  assign seq_obs_valid_o       = cur_valid_q;
  assign seq_obs_chan_o        = cur_ctx_q.chan;

  // Decoded fields the read stream does not need.
  logic unused_info;
  assign unused_info = ^{cur_info.tag, cur_info.scalar};

endmodule
