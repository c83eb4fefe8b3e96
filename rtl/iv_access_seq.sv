// Access sequencer: owner of every slice. Turns the current element-wise or
// dot context into the command read stream (VS1, VS2, VD per step) and hands
// gather/scatter contexts to iv_gs_unit; holds the write-queue credits of both,
// switches to a preloaded context at a slice end, drops aborted contexts.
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
    // Gather/scatter unit: slice hand-over and credits
    output logic                         seq_gs_start_o,
    output logic       [      ChanW-1:0] seq_gs_chan_o,
    output logic       [      StepW-1:0] seq_gs_next_step_o,
    output logic                         seq_gs_run_o,
    output logic                         seq_gs_pre_live_o,
    output logic                         seq_gs_credit_avail_o,
    input  logic                         gs_seq_credit_take_i,
    input  logic                         gs_seq_done_i,
    input  logic       [      StepW-1:0] gs_seq_next_step_i,
    input  logic                         gs_seq_all_issued_i,
    // Observation: channel of the current slice
    output logic                         seq_obs_valid_o,
    output logic       [      ChanW-1:0] seq_obs_chan_o,
    output logic                         tmr_mismatch_o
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
  // Every register that steers the read stream, the credits or the reports is
  // a TMR register: one upset there could issue reads past a command, lose or
  // mint credits, or drop a report, and so hang a channel or the engine. Only
  // the report fields, live for the one cycle of their valid pulse, are plain.

  // A context as the sequencer holds it: the decoded command less its tag and
  // scalar, which the read stream does not use, and the next step to issue.
  typedef struct packed {
    logic [ChanW-1:0]    chan;
    exe_e                exe;
    logic                ew16;
    logic                scalar_form;
    logic [RegAddrW-1:0] vd_head;
    logic [RegAddrW-1:0] vs1_head;
    logic [RegAddrW-1:0] vs2_head;
    logic [StepW-1:0]    nsteps;
    logic [LaneCntW-1:0] last_lanes;
    logic [StepW-1:0]    next_step;
  } seq_ctx_t;

  // The request register holds a read: address and tag (no write data).
  typedef struct packed {
    logic [RegAddrW-1:0] addr;
    cmd_tag_t            tag;
  } seq_req_t;

  function automatic seq_ctx_t held_ctx(input slice_ctx_t ctx);
    seq_ctx_t held;
    held.chan        = ctx.chan;
    held.exe         = ctx.info.exe;
    held.ew16        = ctx.info.ew16;
    held.scalar_form = ctx.info.scalar_form;
    held.vd_head     = ctx.info.vd_head;
    held.vs1_head    = ctx.info.vs1_head;
    held.vs2_head    = ctx.info.vs2_head;
    held.nsteps      = ctx.info.nsteps;
    held.last_lanes  = ctx.info.last_lanes;
    held.next_step   = ctx.next_step;
    return held;
  endfunction

  // Current context: next_step is the step being issued, cur_phase_q the
  // operand of its next read.
  logic                      cur_valid_q;
  seq_ctx_t                  cur_ctx_q;
  opnd_e                     cur_phase_q;
  logic       [  SliceW-1:0] slice_cnt_q;  // steps finished in this slice

  logic                      pre_valid_q;
  seq_ctx_t                  pre_ctx_q;

  logic                      seq_arb_valid_q;
  seq_req_t                  seq_arb_req_q;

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

  // The decoded command in its package form (tag and scalar are not held).
  always_comb begin
    cur_info             = '0;
    cur_info.exe         = cur_ctx_q.exe;
    cur_info.ew16        = cur_ctx_q.ew16;
    cur_info.scalar_form = cur_ctx_q.scalar_form;
    cur_info.vd_head     = cur_ctx_q.vd_head;
    cur_info.vs1_head    = cur_ctx_q.vs1_head;
    cur_info.vs2_head    = cur_ctx_q.vs2_head;
    cur_info.nsteps      = cur_ctx_q.nsteps;
    cur_info.last_lanes  = cur_ctx_q.last_lanes;
  end

  assign cur_step = cur_ctx_q.next_step;

  // Gather and scatter contexts are run by iv_gs_unit: no read of our own.
  logic cur_is_gs;
  assign cur_is_gs = (cur_info.exe == EXE_GATHER) || (cur_info.exe == EXE_SCATTER);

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
  logic                   abort_cur;
  logic                   abort_pre;
  logic                   abort_req;
  logic                   abort_open;
  logic                   credit_free;
  logic                   req_load_en;
  logic                   rd_avail;
  logic                   rd_load;
  logic                   step_take;
  logic                   step_done;
  logic                   all_issued;
  logic                   gs_run;
  logic                   gs_leave;
  logic                   gs_all_issued;
  logic                   slice_full;
  logic                   pre_live;
  logic                   cur_switch;
  logic                   cur_leave;
  logic                   cur_free;
  logic                   pre_drop;
  logic                   pre_move;
  logic                   ctx_accept;
  logic                   ctx_direct;
  logic                   ctx_to_pre;
  logic                   cur_load;
  logic                   step_commit;
  logic                   credit_refund;

  // Mismatch flags of the TMR registers, ORed into tmr_mismatch_o for the
  // global counter.
  logic                   abort_hold_mismatch;
  logic                   cur_valid_mismatch;
  logic                   cur_ctx_mismatch;
  logic                   cur_phase_mismatch;
  logic                   slice_cnt_mismatch;
  logic                   pre_valid_mismatch;
  logic                   pre_ctx_mismatch;
  logic                   req_valid_mismatch;
  logic                   req_mismatch;
  logic                   credit_mismatch;
  logic                   open_mismatch;
  logic                   open_chan_mismatch;
  logic                   rpt_valid_mismatch;

  // An abort stays in force one cycle past the scheduler's level, so a preload
  // whose drop waits a cycle for the report slot goes even if the command has
  // retired meanwhile.
  logic [MaxChannels-1:0] abort_hold_q;
  logic [MaxChannels-1:0] abort_chan;
  logic                   abort_hold_en;

  assign abort_hold_en = (sched_seq_abort_i != '0) || (abort_hold_q != '0);

  iv_tmr_reg #(
      .WIDTH(MaxChannels)
  ) u_abort_hold (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (abort_hold_en),
      .d_i       (sched_seq_abort_i),
      .q_o       (abort_hold_q),
      .mismatch_o(abort_hold_mismatch)
  );

  assign abort_chan = sched_seq_abort_i | abort_hold_q;

  assign abort_cur = cur_valid_q && abort_chan[cur_ctx_q.chan];
  assign abort_pre = pre_valid_q && abort_chan[pre_ctx_q.chan];
  assign abort_req = seq_arb_valid_q && abort_chan[seq_arb_req_q.tag.chan];
  assign abort_open = open_q && abort_chan[open_chan_q];

  // A step starts only with a free credit; its later reads need none.
  assign credit_free = (credit_q != '0);
  assign req_load_en = !seq_arb_valid_q || arb_seq_grant_i;
  assign rd_avail = cur_valid_q && !cur_is_gs && !abort_cur &&
      ((cur_phase_q != OPND_VS1) || credit_free);
  assign rd_load = req_load_en && rd_avail;
  assign step_take = rd_load && (cur_phase_q == OPND_VS1);
  assign step_done = rd_load && rd_step_end;
  assign slice_full = (slice_cnt_q == SliceLast);

  // A gather/scatter slice ends when the unit says so (its own budget decides)
  // or by an abort; the unit's report replaces the step counter's.
  assign gs_run = cur_valid_q && cur_is_gs && !abort_cur;
  assign gs_leave = gs_run && gs_seq_done_i;
  assign gs_all_issued = gs_leave && gs_seq_all_issued_i;
  assign all_issued = (step_done && last_step) || gs_all_issued;

  // At a slice end with steps left, switch only to a preload that will run;
  // without one the channel keeps the port for a fresh slice.
  assign pre_live = pre_valid_q && !abort_pre;
  assign cur_switch = step_done && !last_step && slice_full && pre_live;
  assign cur_leave = all_issued || cur_switch || gs_leave || abort_cur;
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
  logic                         cur_valid_en;
  logic                         cur_ctx_en;
  seq_ctx_t                     cur_ctx_d;
  logic                         cur_phase_en;
  opnd_e                        cur_phase_d;
  logic     [$bits(opnd_e)-1:0] cur_phase_vote;
  logic                         slice_cnt_en;
  logic     [       SliceW-1:0] slice_cnt_d;
  logic                         pre_valid_en;

  assign cur_valid_en = cur_load || cur_leave;

  iv_tmr_reg #(
      .WIDTH(1)
  ) u_cur_valid (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (cur_valid_en),
      .d_i       (cur_load),
      .q_o       (cur_valid_q),
      .mismatch_o(cur_valid_mismatch)
  );

  // A load takes the preload or the offered context; an issued step moves the
  // step counter on.
  assign cur_ctx_en = cur_load || step_done;

  always_comb begin
    if (pre_move) begin
      cur_ctx_d = pre_ctx_q;
    end else if (ctx_direct) begin
      cur_ctx_d = held_ctx(sched_seq_ctx_i);
    end else begin
      cur_ctx_d           = cur_ctx_q;
      cur_ctx_d.next_step = cur_step + StepW'(1);
    end
  end

  iv_tmr_reg #(
      .WIDTH($bits(seq_ctx_t))
  ) u_cur_ctx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (cur_ctx_en),
      .d_i       (cur_ctx_d),
      .q_o       (cur_ctx_q),
      .mismatch_o(cur_ctx_mismatch)
  );

  assign cur_phase_en = cur_load || rd_load;
  assign cur_phase_d  = (cur_load || step_done) ? OPND_VS1 : rd_next_phase;

  iv_tmr_reg #(
      .WIDTH($bits(opnd_e)),
      .RESET_VALUE(OPND_VS1)
  ) u_cur_phase (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (cur_phase_en),
      .d_i       (cur_phase_d),
      .q_o       (cur_phase_vote),
      .mismatch_o(cur_phase_mismatch)
  );

  assign cur_phase_q  = opnd_e'(cur_phase_vote);

  assign slice_cnt_en = cur_load || step_done;
  assign slice_cnt_d  = (cur_load || slice_full) ? '0 : slice_cnt_q + SliceW'(1);

  iv_tmr_reg #(
      .WIDTH(SliceW)
  ) u_slice_cnt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (slice_cnt_en),
      .d_i       (slice_cnt_d),
      .q_o       (slice_cnt_q),
      .mismatch_o(slice_cnt_mismatch)
  );

  assign pre_valid_en = ctx_to_pre || pre_move || pre_drop;

  iv_tmr_reg #(
      .WIDTH(1)
  ) u_pre_valid (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (pre_valid_en),
      .d_i       (ctx_to_pre),
      .q_o       (pre_valid_q),
      .mismatch_o(pre_valid_mismatch)
  );

  iv_tmr_reg #(
      .WIDTH($bits(seq_ctx_t))
  ) u_pre_ctx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (ctx_to_pre),
      .d_i       (held_ctx(sched_seq_ctx_i)),
      .q_o       (pre_ctx_q),
      .mismatch_o(pre_ctx_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Request register: loaded when empty or granted; an aborted request that
  // was not granted leaves it empty for a cycle.
  // ---------------------------------------------------------------------------
  logic     seq_arb_valid_en;
  seq_req_t seq_arb_req_d;

  assign seq_arb_valid_en = req_load_en || abort_req;

  iv_tmr_reg #(
      .WIDTH(1)
  ) u_seq_arb_valid (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (seq_arb_valid_en),
      .d_i       (rd_load),
      .q_o       (seq_arb_valid_q),
      .mismatch_o(req_valid_mismatch)
  );

  assign seq_arb_req_d.addr = rd_req.addr;
  assign seq_arb_req_d.tag  = rd_req.tag;

  iv_tmr_reg #(
      .WIDTH($bits(seq_req_t))
  ) u_seq_arb_req (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (rd_load),
      .d_i       (seq_arb_req_d),
      .q_o       (seq_arb_req_q),
      .mismatch_o(req_mismatch)
  );

  assign seq_arb_valid_o = seq_arb_valid_q;

  always_comb begin
    seq_arb_req_o      = '0;
    seq_arb_req_o.we   = 1'b0;
    seq_arb_req_o.addr = seq_arb_req_q.addr;
    seq_arb_req_o.tag  = seq_arb_req_q.tag;
  end

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  logic               credit_en;
  logic [CreditW-1:0] credit_d;
  logic               open_en;

  assign step_commit   = seq_arb_valid_q && arb_seq_grant_i && seq_arb_req_q.tag.step_end;
  assign credit_refund = abort_open && !step_commit;

  // The gather/scatter unit takes credits only while its context is current,
  // when the sequencer takes none.
  logic gs_take;
  assign gs_take = gs_seq_credit_take_i && credit_free;

  assign credit_en = step_take || gs_take || wq_seq_credit_i || credit_refund;
  assign credit_d = credit_q - CreditW'(step_take) - CreditW'(gs_take) +
      CreditW'(wq_seq_credit_i) + CreditW'(credit_refund);

  iv_tmr_reg #(
      .WIDTH(CreditW),
      .RESET_VALUE(CreditW'(WqDepth))
  ) u_credit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (credit_en),
      .d_i       (credit_d),
      .q_o       (credit_q),
      .mismatch_o(credit_mismatch)
  );

  assign open_en = step_take || step_commit || credit_refund;

  iv_tmr_reg #(
      .WIDTH(1)
  ) u_open (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (open_en),
      .d_i       (step_take),
      .q_o       (open_q),
      .mismatch_o(open_mismatch)
  );

  iv_tmr_reg #(
      .WIDTH(ChanW)
  ) u_open_chan (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (step_take),
      .d_i       (cur_ctx_q.chan),
      .q_o       (open_chan_q),
      .mismatch_o(open_chan_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Reports
  // ---------------------------------------------------------------------------
  slice_rpt_t rpt_d;
  logic       rpt_load;
  logic       rpt_valid_en;

  always_comb begin
    if (cur_leave) begin
      rpt_d.chan = cur_ctx_q.chan;
      if (abort_cur) begin
        rpt_d.next_step = cur_step;
      end else if (cur_is_gs) begin
        rpt_d.next_step = gs_seq_next_step_i;
      end else begin
        rpt_d.next_step = cur_step + StepW'(1);
      end
      rpt_d.all_issued = all_issued;
    end else begin
      rpt_d.chan       = pre_ctx_q.chan;
      rpt_d.next_step  = pre_ctx_q.next_step;
      rpt_d.all_issued = 1'b0;
    end
  end

  assign rpt_load     = cur_leave || pre_drop;
  assign rpt_valid_en = rpt_load || rpt_valid_q;

  iv_tmr_reg #(
      .WIDTH(1)
  ) u_rpt_valid (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (rpt_valid_en),
      .d_i       (rpt_load),
      .q_o       (rpt_valid_q),
      .mismatch_o(rpt_valid_mismatch)
  );

  always_ff @(posedge clk_i) begin
    if (rpt_load) begin
      rpt_q <= rpt_d;
    end
  end

  assign seq_sched_ctx_ready_o = !pre_valid_q;
  assign seq_sched_rpt_valid_o = rpt_valid_q;
  assign seq_sched_rpt_o       = rpt_q;
  assign seq_obs_valid_o       = cur_valid_q;
  assign seq_obs_chan_o        = cur_ctx_q.chan;

  // ---------------------------------------------------------------------------
  // Gather/scatter hand-over: start marks the first cycle a loaded gather or
  // scatter context is current; run holds while it stays current and live.
  // ---------------------------------------------------------------------------
  logic gs_start_q;
  logic gs_start_d;
  logic gs_start_en;
  logic gs_start_mismatch;

  assign gs_start_d = cur_load && ((cur_ctx_d.exe == EXE_GATHER) || (cur_ctx_d.exe == EXE_SCATTER));
  assign gs_start_en = gs_start_d || gs_start_q;

  iv_tmr_reg #(
      .WIDTH(1)
  ) u_gs_start (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (gs_start_en),
      .d_i       (gs_start_d),
      .q_o       (gs_start_q),
      .mismatch_o(gs_start_mismatch)
  );

  assign seq_gs_start_o        = gs_start_q;
  assign seq_gs_chan_o         = cur_ctx_q.chan;
  assign seq_gs_next_step_o    = cur_step;
  assign seq_gs_run_o          = gs_run;
  assign seq_gs_pre_live_o     = pre_live;
  assign seq_gs_credit_avail_o = credit_free;

  // Decoded fields the read stream does not need, the write fields of a read
  // (constant; the request register holds address and tag only).
  logic unused_info;
  assign unused_info = ^{cur_info.tag, cur_info.scalar, sched_seq_ctx_i.info.tag,
                         sched_seq_ctx_i.info.scalar, rd_req.we, rd_req.wdata};
  assign tmr_mismatch_o = abort_hold_mismatch | cur_valid_mismatch | cur_ctx_mismatch |
      cur_phase_mismatch | slice_cnt_mismatch | pre_valid_mismatch | pre_ctx_mismatch |
      req_valid_mismatch | req_mismatch | credit_mismatch | open_mismatch | open_chan_mismatch |
      rpt_valid_mismatch | gs_start_mismatch;

endmodule
