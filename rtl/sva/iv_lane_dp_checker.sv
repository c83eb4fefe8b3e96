// Lane datapath invariants: one write-queue entry per step at a fixed latency,
// entry fields and kinds from the response stream, one abort per command.
module iv_lane_dp_checker
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input pool_rsp_t               pool_dp_rsp_i,
    input cmd_info_t               sched_dp_info_i       [CHANNELS],
    input logic                    dp_wq_valid_o,
    input wq_entry_t               dp_wq_entry_o,
    input logic                    dp_sched_abort_valid_o,
    input logic      [  ChanW-1:0] dp_sched_abort_chan_o,
    input logic      [DataW/8-1:0] keep_new_enc_q
);

  // Checks run once a reset has been seen. Verilator can fire a clock edge at
  // time zero on random initial values, before the bench drives any reset; the
  // wide key makes a random initial value that looks armed vanishingly rare.
  // (Naming rst_ni directly in a property beside its asynchronous flops also
  // makes the lint report it as both a synchronous and an asynchronous net.)
  localparam logic [31:0] ArmKey = 32'h5ECA_0A11;
  logic [31:0] arm_q;
  logic        checks_off;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q <= ArmKey;
    end else begin
      arm_q <= arm_q;
    end
  end

  assign checks_off = !rst_ni || (arm_q != ArmKey);

  typedef enum logic [1:0] {
    KIND_NORMAL,
    KIND_MARKER,
    KIND_DEAD
  } kind_e;

  // ---------------------------------------------------------------------------
  // Reference of the step stream, from the responses alone
  // ---------------------------------------------------------------------------
  logic      rsp_cmd;
  logic      step_end;
  cmd_info_t rsp_info;
  logic      col_poison_q;
  logic      step_poison;
  logic      step_elementwise;

  assign rsp_cmd  = pool_dp_rsp_i.valid && (pool_dp_rsp_i.src == SRC_CMD);
  assign step_end = rsp_cmd && pool_dp_rsp_i.tag.step_end;

  always_comb begin
    rsp_info = sched_dp_info_i[0];
    for (int unsigned chan_index = 1; chan_index < CHANNELS; chan_index++) begin
      if (pool_dp_rsp_i.tag.chan == ChanW'(chan_index)) begin
        rsp_info = sched_dp_info_i[chan_index];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_poison_q <= 1'b0;
    end else if (rsp_cmd) begin
      col_poison_q <= pool_dp_rsp_i.uncorrectable ||
          ((pool_dp_rsp_i.tag.opnd != OPND_VS1) && col_poison_q);
    end
  end

  assign step_poison = pool_dp_rsp_i.uncorrectable ||
      ((pool_dp_rsp_i.tag.opnd != OPND_VS1) && col_poison_q);
  assign step_elementwise = (rsp_info.exe == EXE_ADD) || (rsp_info.exe == EXE_SUB) ||
      (rsp_info.exe == EXE_MUL) || (rsp_info.exe == EXE_AXPY);

  // Stage one: after the response cycle (the abort is reported here).
  logic                 s1_valid_q;
  logic  [   ChanW-1:0] s1_chan_q;
  logic  [RegAddrW-1:0] s1_dest_q;
  logic                 s1_first_q;
  logic                 s1_last_q;
  logic                 s1_poison_q;
  logic                 s1_elementwise_q;
  logic  [CHANNELS-1:0] dead_q;
  logic                 s1_dead;
  kind_e                s1_kind;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= step_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_end) begin
      s1_chan_q        <= pool_dp_rsp_i.tag.chan;
      s1_dest_q        <= pool_dp_rsp_i.tag.dest;
      s1_first_q       <= pool_dp_rsp_i.tag.first;
      s1_last_q        <= pool_dp_rsp_i.tag.last;
      s1_poison_q      <= step_poison;
      s1_elementwise_q <= step_elementwise;
    end
  end

  always_comb begin
    s1_dead = 1'b0;
    for (int unsigned chan_index = 0; chan_index < CHANNELS; chan_index++) begin
      if (s1_chan_q == ChanW'(chan_index)) begin
        s1_dead = dead_q[chan_index] && !s1_first_q;
      end
    end
    if (s1_dead) begin
      s1_kind = KIND_DEAD;
    end else if (s1_poison_q) begin
      s1_kind = KIND_MARKER;
    end else begin
      s1_kind = KIND_NORMAL;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q <= '0;
    end else begin
      for (int unsigned chan_index = 0; chan_index < CHANNELS; chan_index++) begin
        if (s1_valid_q && (s1_chan_q == ChanW'(chan_index))) begin
          dead_q[chan_index] <= s1_dead || s1_poison_q;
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
    end else begin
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

  c_dp_poison_cleared :
  cover property (@(posedge clk_i) disable iff (checks_off)
      s1_valid_q && s1_first_q && (dead_q != '0) && !s1_poison_q);

  c_dp_dead_step :
  cover property (@(posedge clk_i) disable iff (checks_off) s1_valid_q && (s1_kind == KIND_DEAD));

  c_dp_dot_accumulate :
  cover property (@(posedge clk_i) disable iff (checks_off)
      step_end && (rsp_info.exe == EXE_DOT) && !pool_dp_rsp_i.tag.first);

  // A dot step following another channel's step: the accumulators interleave.
  c_dp_dot_interleave :
  cover property (@(posedge clk_i) disable iff (checks_off)
      step_end && (rsp_info.exe == EXE_DOT) && !pool_dp_rsp_i.tag.first && s1_valid_q &&
      (s1_chan_q != pool_dp_rsp_i.tag.chan));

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
    .dp_wq_valid_o         (dp_wq_valid_o),
    .dp_wq_entry_o         (dp_wq_entry_o),
    .dp_sched_abort_valid_o(dp_sched_abort_valid_o),
    .dp_sched_abort_chan_o (dp_sched_abort_chan_o),
    .keep_new_enc_q        (keep_new_enc_q)
);
