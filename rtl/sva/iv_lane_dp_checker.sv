// Lane datapath invariants: one write-queue entry per step at a fixed latency,
// entry kinds derived per channel from the response stream, one abort per
// command, the decode-stage tag ahead of every response, the scheduler's
// command information behind every response from its decode stage on, and
// the consequences of an accumulator check (abort code, marker, counts).
module iv_lane_dp_checker
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input pool_rsp_t               pool_dp_rsp_i,
    input cmd_info_t               sched_dp_info_i       [CHANNELS],
    input logic                    pool_dp_valid_dec_i,
    input src_e                    pool_dp_src_dec_i,
    input cmd_tag_t                pool_dp_tag_dec_i,
    input logic                    dp_wq_valid_o,
    input wq_entry_t               dp_wq_entry_o,
    input logic                    dp_sched_abort_valid_o,
    input logic      [  ChanW-1:0] dp_sched_abort_chan_o,
    input err_e                    dp_sched_abort_code_o,
    input logic                    dp_fe_acc_corr_o,
    input logic                    dp_fe_acc_uncorr_o,
    input logic      [DataW/8-1:0] keep_new_enc_q,
    // The EX1 check's verdicts on the step in EX2 (the design's flops): the
    // checker takes the verdict and checks what follows from it.
    input logic                    acc_corr_ex2_q,
    input logic                    acc_uncorr_ex2_q
);

  logic checks_off;
  logic armed_unused;

  // Checks run once a clock edge has seen the reset.
  iv_sva_arm u_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .armed_o     (armed_unused),
      .checks_off_o(checks_off)
  );

  typedef enum logic [1:0] {
    KIND_NORMAL,
    KIND_MARKER,
    KIND_DEAD
  } kind_e;

  // ---------------------------------------------------------------------------
  // Reference of the step stream, from the responses alone
  // ---------------------------------------------------------------------------
  // Kept per channel, unlike the design's single collector: whether the open
  // step of the channel has seen an uncorrectable word (a VS1 response opens
  // a step), and whether its current command has had a poisoned step (its
  // first step starts it afresh). The entry kind follows from these two.
  logic                     rsp_cmd;
  logic                     step_end;
  logic      [   ChanW-1:0] rsp_chan;
  cmd_info_t                rsp_info;
  logic                     step_elementwise;
  logic      [CHANNELS-1:0] step_bad_q;
  logic      [CHANNELS-1:0] cmd_poisoned_q;
  logic                     chan_step_bad;
  logic                     chan_cmd_poisoned;
  logic                     rsp_step_bad;
  logic                     rsp_dead;
  kind_e                    rsp_kind;

  assign rsp_cmd  = pool_dp_rsp_i.valid && (pool_dp_rsp_i.src == SRC_CMD);
  assign step_end = rsp_cmd && pool_dp_rsp_i.tag.step_end;
  assign rsp_chan = pool_dp_rsp_i.tag.chan;

  always_comb begin
    rsp_info = sched_dp_info_i[0];
    chan_step_bad = step_bad_q[0];
    chan_cmd_poisoned = cmd_poisoned_q[0];
    for (int unsigned chan_index = 1; chan_index < CHANNELS; chan_index++) begin
      if (rsp_chan == ChanW'(chan_index)) begin
        rsp_info = sched_dp_info_i[chan_index];
        chan_step_bad = step_bad_q[chan_index];
        chan_cmd_poisoned = cmd_poisoned_q[chan_index];
      end
    end
  end

  // This response's step so far, itself included.
  assign rsp_step_bad = pool_dp_rsp_i.uncorrectable ||
      ((pool_dp_rsp_i.tag.opnd != OPND_VS1) && chan_step_bad);
  // A later step of a command that already had a poisoned step.
  assign rsp_dead = !pool_dp_rsp_i.tag.first && chan_cmd_poisoned;

  always_comb begin
    if (rsp_dead) begin
      rsp_kind = KIND_DEAD;
    end else if (rsp_step_bad) begin
      rsp_kind = KIND_MARKER;
    end else begin
      rsp_kind = KIND_NORMAL;
    end
  end

  // An accumulator abort is known a cycle after its step's response (see
  // stage one below) and poisons the command from then on.
  logic             acc_abort_now;
  logic [ChanW-1:0] s1_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_bad_q     <= '0;
      cmd_poisoned_q <= '0;
    end else begin
      for (int unsigned chan_index = 0; chan_index < CHANNELS; chan_index++) begin
        if (rsp_cmd && (rsp_chan == ChanW'(chan_index))) begin
          step_bad_q[chan_index] <= rsp_step_bad;
          if (step_end) begin
            cmd_poisoned_q[chan_index] <= rsp_dead || rsp_step_bad ||
                (acc_abort_now && (s1_chan_q == ChanW'(chan_index)));
          end else if (acc_abort_now && (s1_chan_q == ChanW'(chan_index))) begin
            cmd_poisoned_q[chan_index] <= 1'b1;
          end
        end else if (acc_abort_now && (s1_chan_q == ChanW'(chan_index))) begin
          cmd_poisoned_q[chan_index] <= 1'b1;
        end
      end
    end
  end

  assign step_elementwise = (rsp_info.exe == EXE_ADD) || (rsp_info.exe == EXE_SUB) ||
      (rsp_info.exe == EXE_MUL) || (rsp_info.exe == EXE_AXPY);

  // ---------------------------------------------------------------------------
  // The scheduler's command information behind every response
  // ---------------------------------------------------------------------------
  // The datapath takes each step's operation from sched_dp_info_i in the cycle
  // of its step_end response, so the channel's information must be its active
  // command's from the command's first read to its last. The checker records
  // it at the command's first response (step 0, VS1) and holds every later
  // response of the command to it and to its tag and address. Responses of a
  // poisoned command's later steps are exempt: their entries write nothing.
  logic      [CHANNELS-1:0] cmd_open_q;
  cmd_info_t                cmd_info_q    [CHANNELS];
  logic                     rsp_opens;
  logic                     chan_cmd_open;
  cmd_info_t                chan_cmd_info;
  logic      [RegAddrW-1:0] rsp_opnd_head;
  logic      [   StepW-1:0] rsp_step;
  logic                     rsp_checked;

  assign rsp_opens   = rsp_cmd && pool_dp_rsp_i.tag.first && (pool_dp_rsp_i.tag.opnd == OPND_VS1);
  assign rsp_checked = rsp_cmd && !rsp_dead;

  always_comb begin
    chan_cmd_open = cmd_open_q[0];
    chan_cmd_info = cmd_info_q[0];
    for (int unsigned chan_index = 1; chan_index < CHANNELS; chan_index++) begin
      if (rsp_chan == ChanW'(chan_index)) begin
        chan_cmd_open = cmd_open_q[chan_index];
        chan_cmd_info = cmd_info_q[chan_index];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_open_q <= '0;
    end else if (rsp_cmd) begin
      for (int unsigned chan_index = 0; chan_index < CHANNELS; chan_index++) begin
        if (rsp_chan == ChanW'(chan_index)) begin
          cmd_open_q[chan_index] <= !(step_end && pool_dp_rsp_i.tag.last) &&
              (rsp_opens || cmd_open_q[chan_index]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned chan_index = 0; chan_index < CHANNELS; chan_index++) begin
      if (rsp_opens && (rsp_chan == ChanW'(chan_index))) begin
        cmd_info_q[chan_index] <= sched_dp_info_i[chan_index];
      end
    end
  end

  // The step a response belongs to, from its address and the information:
  // the destination register counts the steps of an element-wise command, the
  // source register those of a dot product.
  always_comb begin
    unique case (pool_dp_rsp_i.tag.opnd)
      OPND_VS2: rsp_opnd_head = rsp_info.vs2_head;
      OPND_VD:  rsp_opnd_head = rsp_info.vd_head;
      default:  rsp_opnd_head = rsp_info.vs1_head;
    endcase
  end

  assign rsp_step = StepW'(pool_dp_rsp_i.addr - rsp_opnd_head);

  a_info_names_operation :
  assert property (@(posedge clk_i) disable iff (checks_off)
      rsp_checked |-> (rsp_info.exe inside {EXE_ADD, EXE_SUB, EXE_MUL, EXE_AXPY, EXE_DOT}) &&
      (rsp_step < rsp_info.nsteps));

  a_info_matches_response :
  assert property (@(posedge clk_i) disable iff (checks_off)
      rsp_checked |-> (pool_dp_rsp_i.tag.dest == ((rsp_info.exe == EXE_DOT) ? rsp_info.vd_head :
                                                  rsp_info.vd_head + RegAddrW'(rsp_step))) &&
      (pool_dp_rsp_i.tag.first == (rsp_step == '0)) &&
      (pool_dp_rsp_i.tag.last == (rsp_step == rsp_info.nsteps - StepW'(1))));

  a_command_opens_once :
  assert property (@(posedge clk_i) disable iff (checks_off)
      rsp_opens |-> !chan_cmd_open || chan_cmd_poisoned);

  a_response_in_open_command :
  assert property (@(posedge clk_i) disable iff (checks_off)
      rsp_checked && !rsp_opens |-> chan_cmd_open);

  a_info_stable_in_command :
  assert property (@(posedge clk_i) disable iff (checks_off)
      rsp_checked && !rsp_opens |-> (rsp_info == chan_cmd_info));

  // A step's reads arrive back to back in the command stream: a read other
  // than VS1 continues the step of the previous command response.
  logic                step_open_q;
  logic [   ChanW-1:0] step_chan_q;
  logic [RegAddrW-1:0] step_dest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_open_q <= 1'b0;
    end else if (rsp_cmd) begin
      step_open_q <= !pool_dp_rsp_i.tag.step_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_cmd) begin
      step_chan_q <= rsp_chan;
      step_dest_q <= pool_dp_rsp_i.tag.dest;
    end
  end

  a_step_reads_together :
  assert property (@(posedge clk_i) disable iff (checks_off)
      rsp_cmd && (pool_dp_rsp_i.tag.opnd != OPND_VS1) |-> step_open_q &&
      (rsp_chan == step_chan_q) && (pool_dp_rsp_i.tag.dest == step_dest_q));

  // ---------------------------------------------------------------------------
  // The decode-stage tag leads every command response by one cycle
  // ---------------------------------------------------------------------------
  // The datapath registers its selects from the decode-stage tag and the
  // channel's information in that cycle; both must be the response's own.
  logic      dec_cmd;
  logic      dec_cmd_q;
  cmd_tag_t  dec_tag_q;
  cmd_info_t dec_info_q;

  assign dec_cmd = pool_dp_valid_dec_i && (pool_dp_src_dec_i == SRC_CMD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_cmd_q <= 1'b0;
    end else begin
      dec_cmd_q <= dec_cmd;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_cmd) begin
      dec_tag_q <= pool_dp_tag_dec_i;
      for (int unsigned chan_index = 0; chan_index < CHANNELS; chan_index++) begin
        if (pool_dp_tag_dec_i.chan == ChanW'(chan_index)) begin
          dec_info_q <= sched_dp_info_i[chan_index];
        end
      end
    end
  end

  a_dec_leads_response :
  assert property (@(posedge clk_i) disable iff (checks_off) rsp_cmd == dec_cmd_q);

  a_dec_tag_is_response_tag :
  assert property (@(posedge clk_i) disable iff (checks_off)
      rsp_cmd |-> (pool_dp_rsp_i.tag == dec_tag_q));

  a_info_from_dec :
  assert property (@(posedge clk_i) disable iff (checks_off)
      rsp_checked |-> (dec_info_q == rsp_info));

  // Stage one: after the response cycle (the abort is reported here).
  logic                 s1_valid_q;
  logic  [RegAddrW-1:0] s1_dest_q;
  logic                 s1_first_q;
  logic                 s1_last_q;
  logic                 s1_elementwise_q;
  kind_e                s1_kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (step_end || s1_valid_q) begin
      s1_valid_q <= step_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_end) begin
      s1_chan_q        <= rsp_chan;
      s1_dest_q        <= pool_dp_rsp_i.tag.dest;
      s1_first_q       <= pool_dp_rsp_i.tag.first;
      s1_last_q        <= pool_dp_rsp_i.tag.last;
      s1_elementwise_q <= step_elementwise;
      s1_kind_q        <= rsp_kind;
    end
  end

  // The kind from the responses, revised by the accumulator check: a later
  // step of a command aborted by its sum is dead whatever its operands were
  // (a step behind the aborted one may have been classified before the
  // abort was known), and a step that would have been normal becomes the
  // marker when its sum was uncorrectable.
  logic  [CHANNELS-1:0] acc_aborted_q;
  logic                 s1_acc_aborted;
  kind_e                s1_kind;

  always_comb begin
    s1_acc_aborted = 1'b0;
    for (int unsigned chan_index = 0; chan_index < CHANNELS; chan_index++) begin
      if (s1_chan_q == ChanW'(chan_index)) begin
        s1_acc_aborted = acc_aborted_q[chan_index];
      end
    end
  end

  always_comb begin
    if (!s1_first_q && s1_acc_aborted) begin
      s1_kind = KIND_DEAD;
    end else if ((s1_kind_q == KIND_NORMAL) && acc_uncorr_ex2_q) begin
      s1_kind = KIND_MARKER;
    end else begin
      s1_kind = s1_kind_q;
    end
  end

  assign acc_abort_now = s1_valid_q && (s1_kind_q == KIND_NORMAL) && (s1_kind == KIND_MARKER);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_aborted_q <= '0;
    end else if (s1_valid_q) begin
      for (int unsigned chan_index = 0; chan_index < CHANNELS; chan_index++) begin
        if (s1_chan_q == ChanW'(chan_index)) begin
          acc_aborted_q[chan_index] <= acc_abort_now || (s1_acc_aborted && !s1_first_q);
        end
      end
    end
  end

  // Stage two: the push.
  logic                 s2_valid_q;
  logic  [   ChanW-1:0] s2_chan_q;
  logic  [RegAddrW-1:0] s2_dest_q;
  logic                 s2_last_q;
  logic                 s2_elementwise_q;
  kind_e                s2_kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (s1_valid_q || s2_valid_q) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_chan_q        <= s1_chan_q;
      s2_dest_q        <= s1_dest_q;
      s2_last_q        <= s1_last_q;
      s2_elementwise_q <= s1_elementwise_q;
      s2_kind_q        <= s1_kind;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_one_entry_per_step :
  assert property (@(posedge clk_i) disable iff (checks_off) dp_wq_valid_o == s2_valid_q);

  a_entry_target :
  assert property (@(posedge clk_i) disable iff (checks_off)
      dp_wq_valid_o |-> (dp_wq_entry_o.chan == s2_chan_q) && (dp_wq_entry_o.addr == s2_dest_q));

  a_entry_normal :
  assert property (@(posedge clk_i) disable iff (checks_off)
      dp_wq_valid_o && (s2_kind_q == KIND_NORMAL) |->
      (dp_wq_entry_o.write == (s2_elementwise_q || s2_last_q)) &&
      (dp_wq_entry_o.last == s2_last_q) && !dp_wq_entry_o.aborted);

  a_entry_marker :
  assert property (@(posedge clk_i) disable iff (checks_off)
      dp_wq_valid_o && (s2_kind_q == KIND_MARKER) |->
      !dp_wq_entry_o.write && dp_wq_entry_o.last && dp_wq_entry_o.aborted);

  a_entry_dead :
  assert property (@(posedge clk_i) disable iff (checks_off)
      dp_wq_valid_o && (s2_kind_q == KIND_DEAD) |->
      !dp_wq_entry_o.write && !dp_wq_entry_o.last && !dp_wq_entry_o.aborted);

  a_abort_once :
  assert property (@(posedge clk_i) disable iff (checks_off)
      dp_sched_abort_valid_o == (s1_valid_q && (s1_kind == KIND_MARKER)));

  // A poisoned operand names the abort; an uncorrectable sum alone ACC_ECC.
  a_abort_code :
  assert property (@(posedge clk_i) disable iff (checks_off)
      dp_sched_abort_valid_o |->
      (dp_sched_abort_code_o == ((s1_kind_q == KIND_MARKER) ? ERR_UNCORRECTABLE : ERR_ACC_ECC)));

  // The counts: one per checked sum, none in a dead step; an uncorrectable
  // sum always aborts its command.
  a_acc_corr_count :
  assert property (@(posedge clk_i) disable iff (checks_off)
      dp_fe_acc_corr_o == (s1_valid_q && (s1_kind != KIND_DEAD) && acc_corr_ex2_q));

  a_acc_uncorr_count :
  assert property (@(posedge clk_i) disable iff (checks_off)
      dp_fe_acc_uncorr_o == (s1_valid_q && (s1_kind != KIND_DEAD) && acc_uncorr_ex2_q));

  a_acc_uncorr_aborts :
  assert property (@(posedge clk_i) disable iff (checks_off)
      dp_fe_acc_uncorr_o |-> dp_sched_abort_valid_o);

  a_acc_verdict_one :
  assert property (@(posedge clk_i) disable iff (checks_off)
      s1_valid_q |-> !(acc_corr_ex2_q && acc_uncorr_ex2_q));

  a_abort_chan :
  assert property (@(posedge clk_i) disable iff (checks_off)
      dp_sched_abort_valid_o |-> (dp_sched_abort_chan_o == s1_chan_q));

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------
  c_dp_scalar :
  cover property (@(posedge clk_i) disable iff (checks_off) step_end && rsp_info.scalar_form);

  c_dp_same_source :
  cover property (@(posedge clk_i) disable iff (checks_off)
      step_end && !rsp_info.scalar_form && (rsp_info.vs1_head == rsp_info.vs2_head));

  c_dp_tail_merge :
  cover property (@(posedge clk_i) disable iff (checks_off)
      dp_wq_valid_o && dp_wq_entry_o.write && (keep_new_enc_q != '1));

  c_dp_poison :
  cover property (@(posedge clk_i) disable iff (checks_off) dp_sched_abort_valid_o);

  c_dp_acc_corrected :
  cover property (@(posedge clk_i) disable iff (checks_off) dp_fe_acc_corr_o);

  c_dp_acc_abort :
  cover property (@(posedge clk_i) disable iff (checks_off)
      dp_sched_abort_valid_o && (dp_sched_abort_code_o == ERR_ACC_ECC));

  c_dp_poison_cleared :
  cover property (@(posedge clk_i) disable iff (checks_off)
      step_end && pool_dp_rsp_i.tag.first && chan_cmd_poisoned && (rsp_kind == KIND_NORMAL));

  c_dp_dead_step :
  cover property (@(posedge clk_i) disable iff (checks_off) s1_valid_q && (s1_kind_q == KIND_DEAD));

  c_dp_dot_accumulate :
  cover property (@(posedge clk_i) disable iff (checks_off)
      step_end && (rsp_info.exe == EXE_DOT) && !pool_dp_rsp_i.tag.first);

  // A dot step following another channel's step: the accumulators interleave.
  c_dp_dot_interleave :
  cover property (@(posedge clk_i) disable iff (checks_off)
      step_end && (rsp_info.exe == EXE_DOT) && !pool_dp_rsp_i.tag.first && s1_valid_q &&
      (s1_chan_q != pool_dp_rsp_i.tag.chan));

  // A response of a poisoned command's later step, exempt from the checks on
  // the command information; and a command opening on a channel whose last
  // command was aborted before its last step.
  c_dp_dead_response :
  cover property (@(posedge clk_i) disable iff (checks_off) rsp_cmd && rsp_dead);

  c_dp_open_after_abort :
  cover property (@(posedge clk_i) disable iff (checks_off)
      rsp_opens && chan_cmd_open && chan_cmd_poisoned);

  // Fields the checks above do not look at.
  logic unused_fields;
  assign unused_fields = ^{pool_dp_rsp_i, dp_wq_entry_o, rsp_info};

endmodule

bind iv_lane_dp iv_lane_dp_checker #(
    .CHANNELS(CHANNELS)
) u_iv_lane_dp_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .pool_dp_rsp_i         (pool_dp_rsp_i),
    .sched_dp_info_i       (sched_dp_info_i),
    .pool_dp_valid_dec_i   (pool_dp_valid_dec_i),
    .pool_dp_src_dec_i     (pool_dp_src_dec_i),
    .pool_dp_tag_dec_i     (pool_dp_tag_dec_i),
    .dp_wq_valid_o         (dp_wq_valid_o),
    .dp_wq_entry_o         (dp_wq_entry_o),
    .dp_sched_abort_valid_o(dp_sched_abort_valid_o),
    .dp_sched_abort_chan_o (dp_sched_abort_chan_o),
    .dp_sched_abort_code_o (dp_sched_abort_code_o),
    .dp_fe_acc_corr_o      (dp_fe_acc_corr_o),
    .dp_fe_acc_uncorr_o    (dp_fe_acc_uncorr_o),
    .keep_new_enc_q        (keep_new_enc_q),
    .acc_corr_ex2_q        (acc_corr_ex2_q),
    .acc_uncorr_ex2_q      (acc_uncorr_ex2_q)
);
