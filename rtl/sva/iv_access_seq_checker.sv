// Access sequencer invariants: credit bounds, request handshake, one report
// per accepted context, no reads for an aborting channel, the read order and
// tags of every step, and the gather/scatter hand-over.
module iv_access_seq_checker
  import iv_pkg::*;
#(
    parameter int unsigned SLICE = 16
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 sched_seq_ctx_valid_i,
    input slice_ctx_t                           sched_seq_ctx_i,
    input logic                                 seq_sched_ctx_ready_o,
    input logic                                 seq_sched_rpt_valid_o,
    input slice_rpt_t                           seq_sched_rpt_o,
    input logic       [        MaxChannels-1:0] sched_seq_abort_i,
    input logic                                 seq_arb_valid_o,
    input pool_req_t                            seq_arb_req_o,
    input logic                                 arb_seq_grant_i,
    input logic                                 wq_seq_credit_i,
    // Internal state and decisions
    input logic                                 cur_valid_q,
    input cmd_info_t                            cur_info,
    input logic       [              StepW-1:0] cur_step,
    input logic       [              ChanW-1:0] seq_obs_chan_o,
    input opnd_e                                cur_phase_q,
    input logic                                 pre_valid_q,
    input logic       [$clog2(WqDepth + 1)-1:0] credit_q,
    input logic                                 rd_load,
    input pool_req_t                            rd_req,
    input logic                                 step_take,
    input logic                                 step_done,
    input logic                                 credit_refund,
    input logic                                 cur_switch,
    input logic                                 slice_full,
    input logic                                 last_step,
    input logic                                 pre_live,
    input logic                                 abort_pre,
    input logic                                 cur_leave,
    input logic                                 pre_drop,
    input logic                                 ctx_direct,
    input logic                                 req_load_en,
    input logic       [        MaxChannels-1:0] abort_chan,
    // Gather/scatter hand-over
    input logic                                 cur_is_gs,
    input logic                                 gs_run,
    input logic                                 gs_take,
    input logic                                 gs_all_issued,
    input logic                                 seq_gs_start_o,
    input logic                                 gs_seq_credit_take_i,
    input logic                                 gs_seq_done_i
);

  localparam int unsigned CreditW = $clog2(WqDepth + 1);
  localparam int unsigned Lanes8 = DataW / 8;
  localparam int unsigned Lanes16 = DataW / 16;

  logic checks_off;
  logic armed_unused;

  // Checks run once a clock edge has seen the reset.
  iv_sva_arm u_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .armed_o     (armed_unused),
      .checks_off_o(checks_off)
  );

  logic ctx_accept;
  assign ctx_accept = sched_seq_ctx_valid_i && seq_sched_ctx_ready_o;

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  logic [CreditW+1:0] credit_next;
  assign credit_next = (CreditW + 2)'(credit_q) + (CreditW + 2)'(wq_seq_credit_i) +
      (CreditW + 2)'(credit_refund) - (CreditW + 2)'(step_take) - (CreditW + 2)'(gs_take);

  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (checks_off) credit_q <= CreditW'(WqDepth));

  a_credit_take_needs_free :
  assert property (@(posedge clk_i) disable iff (checks_off) step_take |-> (credit_q != '0));

  a_credit_no_overflow :
  assert property (@(posedge clk_i) disable iff (checks_off)
      credit_next <= (CreditW + 2)'(WqDepth));

  // An abandoned step is never a step that also starts in the same cycle.
  a_refund_not_take :
  assert property (@(posedge clk_i) disable iff (checks_off) !(credit_refund && step_take));

  // The unit takes credits only while its context runs and one is free; the
  // sequencer takes none meanwhile.
  a_gs_take_needs_free :
  assert property (@(posedge clk_i) disable iff (checks_off)
      gs_seq_credit_take_i |-> gs_run && (credit_q != '0));

  a_gs_take_exclusive :
  assert property (@(posedge clk_i) disable iff (checks_off) !(gs_take && step_take));

  // Credit conservation: every credit is free, held by the open step, or held
  // by a step whose step_end read was granted and whose entry has not yet left
  // the write queue. The request register is never empty while a step is open
  // unless the step was abandoned by an abort.
  logic [CreditW+1:0] committed_q;
  logic               open_ref_q;
  logic               open_ref;
  logic               end_granted;
  logic               first_loaded;

  assign end_granted  = seq_arb_valid_o && arb_seq_grant_i && seq_arb_req_o.tag.step_end;
  assign first_loaded = rd_load && (rd_req.tag.opnd == OPND_VS1);
  assign open_ref     = open_ref_q && seq_arb_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
      open_ref_q  <= 1'b0;
    end else begin
      committed_q <= committed_q + (CreditW + 2)'(end_granted) + (CreditW + 2)'(gs_take) -
          (CreditW + 2)'(wq_seq_credit_i);
      open_ref_q <= first_loaded || (open_ref && !end_granted);
    end
  end

  a_credit_conservation :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (CreditW + 2)'(credit_q) + committed_q + (CreditW + 2)'(open_ref) ==
      (CreditW + 2)'(WqDepth));

  a_credit_return_expected :
  assert property (@(posedge clk_i) disable iff (checks_off)
      wq_seq_credit_i |-> (committed_q != '0));

  // ---------------------------------------------------------------------------
  // Request handshake and aborts
  // ---------------------------------------------------------------------------
  logic req_aborting;
  logic rd_aborting;
  // The sequencer holds each abort one cycle past the scheduler's level.
  assign req_aborting = abort_chan[seq_arb_req_o.tag.chan];
  assign rd_aborting  = abort_chan[rd_req.tag.chan];

  a_grant_needs_request :
  assert property (@(posedge clk_i) disable iff (checks_off) arb_seq_grant_i |-> seq_arb_valid_o);

  a_request_stable :
  assert property (@(posedge clk_i) disable iff (checks_off)
      seq_arb_valid_o && !arb_seq_grant_i && !req_aborting |=>
      seq_arb_valid_o && $stable(
      seq_arb_req_o
  ));

  a_request_dropped_on_abort :
  assert property (@(posedge clk_i) disable iff (checks_off)
      seq_arb_valid_o && !arb_seq_grant_i && req_aborting |=> !seq_arb_valid_o);

  a_no_read_for_abort_input :
  assert property (@(posedge clk_i) disable iff (checks_off)
      rd_load |-> !sched_seq_abort_i[rd_req.tag.chan]);

  a_no_read_for_aborting :
  assert property (@(posedge clk_i) disable iff (checks_off) rd_load |-> !rd_aborting);

  a_reads_only :
  assert property (@(posedge clk_i) disable iff (checks_off)
      seq_arb_valid_o |-> !seq_arb_req_o.we && (seq_arb_req_o.wdata == '0));

  // ---------------------------------------------------------------------------
  // Contexts and reports
  // ---------------------------------------------------------------------------
  logic [            2:0] ctx_count_q;
  logic [MaxChannels-1:0] in_seq_q;
  logic [            2:0] held;

  assign held = 3'(cur_valid_q) + 3'(pre_valid_q) + 3'(seq_sched_rpt_valid_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_count_q <= '0;
    end else begin
      ctx_count_q <= ctx_count_q + 3'(ctx_accept) - 3'(seq_sched_rpt_valid_o);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q <= '0;
    end else begin
      for (int unsigned chan_index = 0; chan_index < MaxChannels; chan_index++) begin
        if (ctx_accept && (sched_seq_ctx_i.chan == ChanW'(chan_index))) begin
          in_seq_q[chan_index] <= 1'b1;
        end else if (seq_sched_rpt_valid_o && (seq_sched_rpt_o.chan == ChanW'(chan_index))) begin
          in_seq_q[chan_index] <= 1'b0;
        end
      end
    end
  end

  // Every accepted context is held or reported, and reported only once.
  a_one_report_per_context :
  assert property (@(posedge clk_i) disable iff (checks_off) ctx_count_q == held);

  a_report_of_held_channel :
  assert property (@(posedge clk_i) disable iff (checks_off)
      seq_sched_rpt_valid_o |-> in_seq_q[seq_sched_rpt_o.chan]);

  a_accept_new_channel :
  assert property (@(posedge clk_i) disable iff (checks_off)
      ctx_accept |-> !in_seq_q[sched_seq_ctx_i.chan] ||
      (seq_sched_rpt_valid_o && (seq_sched_rpt_o.chan == sched_seq_ctx_i.chan)));

  a_context_has_steps :
  assert property (@(posedge clk_i) disable iff (checks_off)
      ctx_accept |-> (sched_seq_ctx_i.next_step < sched_seq_ctx_i.info.nsteps) &&
      (sched_seq_ctx_i.info.exe inside {EXE_ADD, EXE_SUB, EXE_MUL, EXE_AXPY, EXE_DOT,
                                       EXE_GATHER, EXE_SCATTER}));

  // Hand-over: no read of the sequencer's own for a gather/scatter context;
  // start only for a current gather/scatter context; done only while it runs.
  a_gs_no_own_read :
  assert property (@(posedge clk_i) disable iff (checks_off) rd_load |-> !cur_is_gs);

  a_gs_start_current :
  assert property (@(posedge clk_i) disable iff (checks_off)
      seq_gs_start_o |-> cur_valid_q && cur_is_gs);

  a_gs_done_while_run :
  assert property (@(posedge clk_i) disable iff (checks_off) gs_seq_done_i |-> gs_run);

  a_gs_leave_on_done :
  assert property (@(posedge clk_i) disable iff (checks_off) gs_seq_done_i |-> cur_leave);

  // A report that says all steps were issued follows the load of the read
  // that ends the command's last step, and only that.
  logic             last_issue_q;
  logic [ChanW-1:0] last_issue_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_issue_q <= 1'b0;
    end else begin
      last_issue_q <= (rd_load && rd_req.tag.last && rd_req.tag.step_end) || gs_all_issued;
    end
  end

  always_ff @(posedge clk_i) begin
    last_issue_chan_q <= gs_all_issued ? seq_obs_chan_o : rd_req.tag.chan;
  end

  a_all_issued_report :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (seq_sched_rpt_valid_o && seq_sched_rpt_o.all_issued) == last_issue_q);

  a_all_issued_chan :
  assert property (@(posedge clk_i) disable iff (checks_off)
      last_issue_q |-> (seq_sched_rpt_o.chan == last_issue_chan_q));

  // ---------------------------------------------------------------------------
  // Read stream: order, step_end and tags of every loaded read
  // ---------------------------------------------------------------------------
  cmd_info_t                ctx_info;
  logic      [   StepW-1:0] ctx_step;
  logic                     two_sources;
  logic                     tail_read;
  logic                     expect_end;
  logic      [RegAddrW-1:0] expect_head;

  assign ctx_info = cur_info;
  assign ctx_step = cur_step;
  assign two_sources = !ctx_info.scalar_form && (ctx_info.vs1_head != ctx_info.vs2_head);
  assign tail_read = (ctx_info.exe inside {EXE_ADD, EXE_SUB, EXE_MUL, EXE_AXPY}) &&
      (ctx_step == ctx_info.nsteps - StepW'(1)) &&
      ((ctx_info.ew16 && (32'(ctx_info.last_lanes) < Lanes16)) ||
       (!ctx_info.ew16 && (32'(ctx_info.last_lanes) < Lanes8)));

  always_comb begin
    unique case (rd_req.tag.opnd)
      OPND_VS1: begin
        expect_end  = !two_sources && !tail_read;
        expect_head = ctx_info.vs1_head;
      end
      OPND_VS2: begin
        expect_end  = !tail_read;
        expect_head = ctx_info.vs2_head;
      end
      default: begin
        expect_end  = 1'b1;
        expect_head = ctx_info.vd_head;
      end
    endcase
  end

  logic                 expect_more_q;
  logic  [   ChanW-1:0] prev_chan_q;
  logic  [RegAddrW-1:0] prev_dest_q;
  opnd_e                prev_opnd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_more_q <= 1'b0;
    end else if (rd_load) begin
      expect_more_q <= !rd_req.tag.step_end;
    end else if (abort_chan[prev_chan_q]) begin
      // The open step of an aborted channel is abandoned.
      expect_more_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_load) begin
      prev_chan_q <= rd_req.tag.chan;
      prev_dest_q <= rd_req.tag.dest;
      prev_opnd_q <= rd_req.tag.opnd;
    end
  end

  a_step_starts_with_vs1 :
  assert property (@(posedge clk_i) disable iff (checks_off)
      rd_load && !expect_more_q |-> (rd_req.tag.opnd == OPND_VS1));

  a_step_continues :
  assert property (@(posedge clk_i) disable iff (checks_off)
      rd_load && expect_more_q |-> (rd_req.tag.chan == prev_chan_q) &&
      (rd_req.tag.dest == prev_dest_q) &&
      (((prev_opnd_q == OPND_VS1) && (rd_req.tag.opnd != OPND_VS1)) ||
       ((prev_opnd_q == OPND_VS2) && (rd_req.tag.opnd == OPND_VD))));

  a_step_end_on_last_read :
  assert property (@(posedge clk_i) disable iff (checks_off)
      rd_load |-> (rd_req.tag.step_end == expect_end));

  a_operand_needed :
  assert property (@(posedge clk_i) disable iff (checks_off)
      rd_load |-> ((rd_req.tag.opnd != OPND_VS2) || two_sources) &&
      ((rd_req.tag.opnd != OPND_VD) || tail_read));

  a_read_tag :
  assert property (@(posedge clk_i) disable iff (checks_off)
      rd_load |-> (rd_req.addr == expect_head + RegAddrW'(ctx_step)) &&
      (rd_req.tag.chan == seq_obs_chan_o) &&
      (rd_req.tag.dest == ((ctx_info.exe == EXE_DOT) ? ctx_info.vd_head :
                           ctx_info.vd_head + RegAddrW'(ctx_step))) &&
      (rd_req.tag.first == (ctx_step == '0)) &&
      (rd_req.tag.last == (ctx_step == ctx_info.nsteps - StepW'(1))));

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------
  c_seq_switch :
  cover property (@(posedge clk_i) disable iff (checks_off) cur_switch);

  c_seq_continue :
  cover property (@(posedge clk_i) disable iff (checks_off)
      step_done && slice_full && !last_step && !pre_live);

  c_seq_dot_multi_slice :
  cover property (@(posedge clk_i) disable iff (checks_off)
      step_done && slice_full && !last_step && (ctx_info.exe == EXE_DOT));

  c_seq_direct_load :
  cover property (@(posedge clk_i) disable iff (checks_off) ctx_direct);

  c_seq_abort_current :
  cover property (@(posedge clk_i) disable iff (checks_off)
      cur_valid_q && abort_chan[seq_obs_chan_o]);

  c_seq_abort_preload :
  cover property (@(posedge clk_i) disable iff (checks_off) pre_drop);

  c_seq_abort_preload_deferred :
  cover property (@(posedge clk_i) disable iff (checks_off) abort_pre && cur_leave);

  c_seq_refund :
  cover property (@(posedge clk_i) disable iff (checks_off) credit_refund);

  c_seq_credit_stall :
  cover property (@(posedge clk_i) disable iff (checks_off)
      cur_valid_q && req_load_en && (cur_phase_q == OPND_VS1) && (credit_q == '0));

  c_seq_scalar :
  cover property (@(posedge clk_i) disable iff (checks_off) rd_load && ctx_info.scalar_form);

  c_seq_same_source :
  cover property (@(posedge clk_i) disable iff (checks_off)
      rd_load && !ctx_info.scalar_form && (ctx_info.vs1_head == ctx_info.vs2_head));

  c_seq_tail_read :
  cover property (@(posedge clk_i) disable iff (checks_off)
      rd_load && (rd_req.tag.opnd == OPND_VD));

  // Fields the checks above do not look at.
  logic unused_fields;
  assign unused_fields = ^{sched_seq_ctx_i, ctx_info, seq_sched_rpt_o, rd_req, SLICE};

endmodule

bind iv_access_seq iv_access_seq_checker #(
    .SLICE(SLICE)
) u_iv_access_seq_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .sched_seq_ctx_valid_i(sched_seq_ctx_valid_i),
    .sched_seq_ctx_i      (sched_seq_ctx_i),
    .seq_sched_ctx_ready_o(seq_sched_ctx_ready_o),
    .seq_sched_rpt_valid_o(seq_sched_rpt_valid_o),
    .seq_sched_rpt_o      (seq_sched_rpt_o),
    .sched_seq_abort_i    (sched_seq_abort_i),
    .seq_arb_valid_o      (seq_arb_valid_o),
    .seq_arb_req_o        (seq_arb_req_o),
    .arb_seq_grant_i      (arb_seq_grant_i),
    .wq_seq_credit_i      (wq_seq_credit_i),
    .cur_valid_q          (cur_valid_q),
    .cur_info             (cur_info),
    .cur_step             (cur_step),
    .seq_obs_chan_o       (seq_obs_chan_o),
    .cur_phase_q          (cur_phase_q),
    .pre_valid_q          (pre_valid_q),
    .credit_q             (credit_q),
    .rd_load              (rd_load),
    .rd_req               (rd_req),
    .step_take            (step_take),
    .step_done            (step_done),
    .credit_refund        (credit_refund),
    .cur_switch           (cur_switch),
    .slice_full           (slice_full),
    .last_step            (last_step),
    .pre_live             (pre_live),
    .abort_pre            (abort_pre),
    .cur_leave            (cur_leave),
    .pre_drop             (pre_drop),
    .ctx_direct           (ctx_direct),
    .req_load_en          (req_load_en),
    .abort_chan           (abort_chan),
    .cur_is_gs            (cur_is_gs),
    .gs_run               (gs_run),
    .gs_take              (gs_take),
    .gs_all_issued        (gs_all_issued),
    .seq_gs_start_o       (seq_gs_start_o),
    .gs_seq_credit_take_i (gs_seq_credit_take_i),
    .gs_seq_done_i        (gs_seq_done_i)
);
