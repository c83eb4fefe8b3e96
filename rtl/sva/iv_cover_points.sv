// Top-level cover points of the verification plan, bound into iron_vector:
// command kinds, error codes, upsets per operand kind, TMR mismatches per
// unit, preemption, reset, gather/scatter corners. Observes only; the
// helper flops below exist for the covers alone.
module iv_cover_points
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        rst_sync_n,
    input logic                        sched_chk_valid,
    input logic         [   ChanW-1:0] sched_chk_chan,
    input chk_verdict_e                chk_sched_verdict,
    input cmd_t                        fifo_sched_head        [CHANNELS],
    input logic         [CHANNELS-1:0] fifo_sched_head_valid,
    input logic         [         3:0] fifo_fe_level          [CHANNELS],
    input chan_status_t                sched_fe_status        [CHANNELS],
    input cmd_info_t                   sched_dp_info          [CHANNELS],
    input logic                        seq_sched_rpt_valid,
    input slice_rpt_t                  seq_sched_rpt,
    input pool_rsp_t                   pool_rsp,
    input logic         [  NumSrc-1:0] src_arb_valid,
    input logic                        seq_gs_start,
    input logic         [   ChanW-1:0] seq_gs_chan,
    input logic         [   StepW-1:0] seq_gs_next_step,
    input logic                        gs_seq_done,
    input logic                        gs_seq_all_issued,
    input logic                        gs_wq_valid,
    input wq_entry_t                   gs_wq_entry,
    input logic                        wq_gs_ready,
    input logic                        wq_sched_retire_valid,
    input logic         [   ChanW-1:0] wq_sched_retire_chan,
    input logic                        wq_sched_retire_aborted,
    input logic         [CHANNELS-1:0] fifo_tmr_mismatch,
    input logic                        sched_tmr_mismatch,
    input logic                        chk_tmr_mismatch,
    input logic                        seq_tmr_mismatch,
    input logic                        dp_tmr_mismatch,
    input logic                        wq_tmr_mismatch,
    input logic                        gs_tmr_mismatch
);

  localparam int unsigned IdxLanes = DataW / 16;
  localparam int unsigned LevelSumW = 8;

  logic armed;
  logic arm_checks_off;
  logic checks_off;

  // Covers count once a clock edge has seen the reset.
  iv_sva_arm u_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .armed_o     (armed),
      .checks_off_o(arm_checks_off)
  );
  assign checks_off = !rst_sync_n || arm_checks_off;

  // ---------------------------------------------------------------------------
  // Every opcode x element width x scalar form, at the start decision
  // (started or rejected)
  // ---------------------------------------------------------------------------
  cmd_t check_cmd;
  assign check_cmd = fifo_sched_head[sched_chk_chan];

  // Generate-loop copies of a cover share one point in the coverage data, so
  // every bin is written out: c_cmd_<opcode>_<int8|int16>_<vv|sf>.
  logic [7:0] check_kind;
  assign check_kind = {check_cmd.opcode, check_cmd.ew16, check_cmd.scalar_form};

  logic check_decided;
  assign check_decided = sched_chk_valid && (chk_sched_verdict != CHK_WAIT);

  c_cmd_add_int8_vv :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_ADD, 1'b0, 1'b0}));

  c_cmd_add_int8_sf :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_ADD, 1'b0, 1'b1}));

  c_cmd_add_int16_vv :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_ADD, 1'b1, 1'b0}));

  c_cmd_add_int16_sf :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_ADD, 1'b1, 1'b1}));

  c_cmd_sub_int8_vv :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_SUB, 1'b0, 1'b0}));

  c_cmd_sub_int8_sf :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_SUB, 1'b0, 1'b1}));

  c_cmd_sub_int16_vv :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_SUB, 1'b1, 1'b0}));

  c_cmd_sub_int16_sf :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_SUB, 1'b1, 1'b1}));

  c_cmd_mul_int8_vv :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_MUL, 1'b0, 1'b0}));

  c_cmd_mul_int8_sf :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_MUL, 1'b0, 1'b1}));

  c_cmd_mul_int16_vv :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_MUL, 1'b1, 1'b0}));

  c_cmd_mul_int16_sf :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_MUL, 1'b1, 1'b1}));

  c_cmd_axpy_int8_vv :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_AXPY, 1'b0, 1'b0}));

  c_cmd_axpy_int8_sf :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_AXPY, 1'b0, 1'b1}));

  c_cmd_axpy_int16_vv :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_AXPY, 1'b1, 1'b0}));

  c_cmd_axpy_int16_sf :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_AXPY, 1'b1, 1'b1}));

  c_cmd_dot_int8_vv :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_DOT, 1'b0, 1'b0}));

  c_cmd_dot_int8_sf :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_DOT, 1'b0, 1'b1}));

  c_cmd_dot_int16_vv :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_DOT, 1'b1, 1'b0}));

  c_cmd_dot_int16_sf :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_DOT, 1'b1, 1'b1}));

  c_cmd_gather_int8_vv :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_GATHER, 1'b0, 1'b0}));

  c_cmd_gather_int8_sf :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_GATHER, 1'b0, 1'b1}));

  c_cmd_gather_int16_vv :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_GATHER, 1'b1, 1'b0}));

  c_cmd_gather_int16_sf :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_GATHER, 1'b1, 1'b1}));

  c_cmd_scatter_int8_vv :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_SCATTER, 1'b0, 1'b0}));

  c_cmd_scatter_int8_sf :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_SCATTER, 1'b0, 1'b1}));

  c_cmd_scatter_int16_vv :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_SCATTER, 1'b1, 1'b0}));

  c_cmd_scatter_int16_sf :
  cover property (@(posedge clk_i) disable iff (checks_off) check_decided && (check_kind == {OP_SCATTER, 1'b1, 1'b1}));

  // ---------------------------------------------------------------------------
  // Every error code, on a halted channel
  // ---------------------------------------------------------------------------
  logic [ERR_ACC_ECC:0] halted_code;

  always_comb begin
    halted_code = '0;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (sched_fe_status[chan].state == CH_HALTED) begin
        halted_code[sched_fe_status[chan].err_code] = 1'b1;
      end
    end
  end

  c_err_illegal :
  cover property (@(posedge clk_i) disable iff (checks_off) halted_code[ERR_ILLEGAL]);

  c_err_range :
  cover property (@(posedge clk_i) disable iff (checks_off) halted_code[ERR_RANGE]);

  c_err_window :
  cover property (@(posedge clk_i) disable iff (checks_off) halted_code[ERR_WINDOW]);

  c_err_overlap :
  cover property (@(posedge clk_i) disable iff (checks_off) halted_code[ERR_OVERLAP]);

  c_err_uncorrectable :
  cover property (@(posedge clk_i) disable iff (checks_off) halted_code[ERR_UNCORRECTABLE]);

  c_err_cmd_ecc :
  cover property (@(posedge clk_i) disable iff (checks_off) halted_code[ERR_CMD_ECC]);

  c_err_gs_parity :
  cover property (@(posedge clk_i) disable iff (checks_off) halted_code[ERR_GS_PARITY]);

  c_err_acc_ecc :
  cover property (@(posedge clk_i) disable iff (checks_off) halted_code[ERR_ACC_ECC]);

  // ---------------------------------------------------------------------------
  // A double-bit upset in each operand kind
  // ---------------------------------------------------------------------------
  logic rsp_cmd_dbe;
  logic rsp_gs_dbe;

  assign rsp_cmd_dbe = pool_rsp.valid && pool_rsp.uncorrectable && (pool_rsp.src == SRC_CMD);
  assign rsp_gs_dbe  = pool_rsp.valid && pool_rsp.uncorrectable && (pool_rsp.src == SRC_GS);

  c_dbe_vs1 :
  cover property (@(posedge clk_i) disable iff (checks_off)
      rsp_cmd_dbe && (pool_rsp.tag.opnd == OPND_VS1));

  c_dbe_vs2 :
  cover property (@(posedge clk_i) disable iff (checks_off)
      rsp_cmd_dbe && (pool_rsp.tag.opnd == OPND_VS2));

  c_dbe_vd_tail :
  cover property (@(posedge clk_i) disable iff (checks_off)
      rsp_cmd_dbe && (pool_rsp.tag.opnd == OPND_VD));

  c_dbe_gs_source :
  cover property (@(posedge clk_i) disable iff (checks_off)
      rsp_gs_dbe && (pool_rsp.tag.opnd == OPND_VS1));

  c_dbe_gs_index :
  cover property (@(posedge clk_i) disable iff (checks_off)
      rsp_gs_dbe && (pool_rsp.tag.opnd == OPND_VS2));

  c_dbe_gs_merge :
  cover property (@(posedge clk_i) disable iff (checks_off)
      rsp_gs_dbe && (pool_rsp.tag.opnd == OPND_VD));

  // ---------------------------------------------------------------------------
  // A TMR mismatch in each unit
  // ---------------------------------------------------------------------------
  c_tmr_cmd_fifo :
  cover property (@(posedge clk_i) disable iff (checks_off) |fifo_tmr_mismatch);

  c_tmr_scheduler :
  cover property (@(posedge clk_i) disable iff (checks_off) sched_tmr_mismatch);

  c_tmr_group_checker :
  cover property (@(posedge clk_i) disable iff (checks_off) chk_tmr_mismatch);

  c_tmr_access_seq :
  cover property (@(posedge clk_i) disable iff (checks_off) seq_tmr_mismatch);

  c_tmr_lane_dp :
  cover property (@(posedge clk_i) disable iff (checks_off) dp_tmr_mismatch);

  c_tmr_write_queue :
  cover property (@(posedge clk_i) disable iff (checks_off) wq_tmr_mismatch);

  c_tmr_gs_unit :
  cover property (@(posedge clk_i) disable iff (checks_off) gs_tmr_mismatch);

  // ---------------------------------------------------------------------------
  // Preempted mid-command while another channel waits on a hazard
  // ---------------------------------------------------------------------------
  // A channel waits from a WAIT verdict until its head starts, is rejected or
  // leaves the FIFO.
  logic [CHANNELS-1:0] chan_waiting_q;
  logic [CHANNELS-1:0] chan_waiting_d;

  always_comb begin
    chan_waiting_d = chan_waiting_q & fifo_sched_head_valid;
    if (sched_chk_valid) begin
      chan_waiting_d[sched_chk_chan] = (chk_sched_verdict == CHK_WAIT);
    end
  end

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      chan_waiting_q <= '0;
    end else begin
      chan_waiting_q <= chan_waiting_d;
    end
  end

  c_preempt_waiting_reader :
  cover property (@(posedge clk_i) disable iff (checks_off)
      seq_sched_rpt_valid && !seq_sched_rpt.all_issued &&
      ((chan_waiting_q & ~(CHANNELS'(1) << seq_sched_rpt.chan)) != '0));

  // ---------------------------------------------------------------------------
  // Reset with eight commands in flight (queued or running)
  // ---------------------------------------------------------------------------
  logic [LevelSumW-1:0] level_sum;
  logic [LevelSumW-1:0] level_sum_q;

  always_comb begin
    level_sum = '0;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      level_sum = level_sum + LevelSumW'(fifo_fe_level[chan]);
    end
  end

  // Sampled every cycle: the value before the reset edge is the one covered.
  always_ff @(posedge clk_i) begin
    level_sum_q <= level_sum;
  end

  c_reset_eight_in_flight :
  cover property (@(posedge clk_i) disable iff (!armed) !rst_sync_n && $past(
      rst_sync_n
  ) && (level_sum_q >= LevelSumW'(8)));

  // ---------------------------------------------------------------------------
  // Scrubber and command reads wanting the port in the same cycle
  // ---------------------------------------------------------------------------
  c_scrub_cmd_collision :
  cover property (@(posedge clk_i) disable iff (checks_off)
      src_arb_valid[SRC_SCRUB] && src_arb_valid[SRC_CMD]);

  c_scrub_gs_collision :
  cover property (@(posedge clk_i) disable iff (checks_off)
      src_arb_valid[SRC_SCRUB] && src_arb_valid[SRC_GS]);

  // ---------------------------------------------------------------------------
  // Gather/scatter corners, seen at the unit's ports
  // ---------------------------------------------------------------------------
  logic                           idx_rsp;
  logic      [IdxLanes-1:0][15:0] idx_lanes;
  cmd_info_t                      idx_info;
  logic      [IdxLanes-1:0]       idx_at_len;
  logic                           idx_all_same;
  logic                           cmd_opens;

  assign idx_rsp = pool_rsp.valid && (pool_rsp.src == SRC_GS) && !pool_rsp.uncorrectable &&
      (pool_rsp.tag.opnd == OPND_VS2) && pool_rsp.tag.step_end;
  assign idx_lanes = pool_rsp.data;
  assign idx_info = sched_dp_info[pool_rsp.tag.chan];
  assign cmd_opens = seq_gs_start && (seq_gs_next_step == '0);

  always_comb begin
    idx_all_same = 1'b1;
    for (int lane = 0; lane < IdxLanes; lane++) begin
      idx_at_len[lane] = ({16'b0, idx_lanes[lane]} == idx_info.scalar);
      idx_all_same = idx_all_same && (idx_lanes[lane] == idx_lanes[0]);
    end
  end

  // An index word of a gather holding an index equal to the source length s.
  c_gs_index_at_length :
  cover property (@(posedge clk_i) disable iff (checks_off)
      idx_rsp && (idx_info.exe == EXE_GATHER) && (idx_at_len != '0));

  // A scatter whose index words all hold one value: tracked per channel from
  // the command's first slice to its retirement.
  logic [CHANNELS-1:0] scat_seen_q;
  logic [CHANNELS-1:0] scat_same_q;
  logic [        15:0] scat_first_q[CHANNELS];
  logic [CHANNELS-1:0] scat_seen_d;
  logic [CHANNELS-1:0] scat_same_d;
  logic [        15:0] scat_first_d[CHANNELS];

  always_comb begin
    scat_seen_d  = scat_seen_q;
    scat_same_d  = scat_same_q;
    scat_first_d = scat_first_q;
    if (cmd_opens) begin
      scat_seen_d[seq_gs_chan] = 1'b0;
      scat_same_d[seq_gs_chan] = 1'b1;
    end
    if (idx_rsp && (idx_info.exe == EXE_SCATTER)) begin
      if (!scat_seen_q[pool_rsp.tag.chan]) begin
        scat_first_d[pool_rsp.tag.chan] = idx_lanes[0];
      end
      scat_seen_d[pool_rsp.tag.chan] = 1'b1;
      scat_same_d[pool_rsp.tag.chan] = scat_same_q[pool_rsp.tag.chan] && idx_all_same &&
          (!scat_seen_q[pool_rsp.tag.chan] ||
           (idx_lanes[0] == scat_first_q[pool_rsp.tag.chan]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      scat_seen_q <= '0;
      scat_same_q <= '0;
    end else begin
      scat_seen_q <= scat_seen_d;
      scat_same_q <= scat_same_d;
    end
  end

  always_ff @(posedge clk_i) begin
    scat_first_q <= scat_first_d;
  end

  c_gs_scatter_all_equal :
  cover property (@(posedge clk_i) disable iff (checks_off)
      wq_sched_retire_valid && !wq_sched_retire_aborted &&
      (sched_dp_info[wq_sched_retire_chan].exe == EXE_SCATTER) &&
      scat_seen_q[wq_sched_retire_chan] && scat_same_q[wq_sched_retire_chan]);

  // A gather/scatter slice ends before its command does (the slice rolls over
  // to a later one).
  c_gs_slice_rollover :
  cover property (@(posedge clk_i) disable iff (checks_off) gs_seq_done && !gs_seq_all_issued);

  // Forwarding distance: a scatter write unit to the word of the run d write
  // units back on the same channel, inside the unit's forwarding window (the
  // window is cleared for a channel when its command opens).
  typedef struct packed {
    logic                valid;
    logic [ChanW-1:0]    chan;
    logic [RegAddrW-1:0] addr;
  } run_tag_t;

  logic                     scat_unit;
  run_tag_t [GsFwdRuns-1:0] run_tag_q;
  run_tag_t [GsFwdRuns-1:0] run_tag_d;

  assign scat_unit = gs_wq_valid && wq_gs_ready &&
      (sched_dp_info[gs_wq_entry.chan].exe == EXE_SCATTER);

  always_comb begin
    run_tag_d = run_tag_q;
    if (cmd_opens) begin
      for (int slot = 0; slot < GsFwdRuns; slot++) begin
        if (run_tag_q[slot].chan == seq_gs_chan) begin
          run_tag_d[slot].valid = 1'b0;
        end
      end
    end
    if (scat_unit) begin
      for (int slot = GsFwdRuns - 1; slot > 0; slot--) begin
        run_tag_d[slot] = run_tag_d[slot-1];
      end
      run_tag_d[0].valid = 1'b1;
      run_tag_d[0].chan  = gs_wq_entry.chan;
      run_tag_d[0].addr  = gs_wq_entry.addr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      run_tag_q <= '0;
    end else begin
      run_tag_q <= run_tag_d;
    end
  end

  logic [GsFwdRuns-1:0] fwd_match;

  always_comb begin
    for (int slot = 0; slot < GsFwdRuns; slot++) begin
      fwd_match[slot] = scat_unit && run_tag_q[slot].valid &&
          (run_tag_q[slot].chan == gs_wq_entry.chan) && (run_tag_q[slot].addr == gs_wq_entry.addr);
    end
  end

  c_gs_fwd_1 :
  cover property (@(posedge clk_i) disable iff (checks_off) fwd_match[0]);

  c_gs_fwd_2 :
  cover property (@(posedge clk_i) disable iff (checks_off) fwd_match[1]);

  c_gs_fwd_3 :
  cover property (@(posedge clk_i) disable iff (checks_off) fwd_match[2]);

  c_gs_fwd_4 :
  cover property (@(posedge clk_i) disable iff (checks_off) fwd_match[3]);

  c_gs_fwd_5 :
  cover property (@(posedge clk_i) disable iff (checks_off) fwd_match[4]);

  c_gs_fwd_6 :
  cover property (@(posedge clk_i) disable iff (checks_off) fwd_match[5]);

  c_gs_fwd_7 :
  cover property (@(posedge clk_i) disable iff (checks_off) fwd_match[6]);

  // Fields the covers above do not look at.
  logic unused_fields;
  assign unused_fields = ^{
      seq_sched_rpt, pool_rsp, gs_wq_entry, sched_dp_info[0], src_arb_valid, check_cmd, halted_code[0],
      idx_info
  };

endmodule

bind iron_vector iv_cover_points #(
    .CHANNELS(CHANNELS)
) u_iv_cover_points (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .rst_sync_n             (rst_sync_n),
    .sched_chk_valid        (sched_chk_valid),
    .sched_chk_chan         (sched_chk_chan),
    .chk_sched_verdict      (chk_sched_verdict),
    .fifo_sched_head        (fifo_sched_head),
    .fifo_sched_head_valid  (fifo_sched_head_valid),
    .fifo_fe_level          (fifo_fe_level),
    .sched_fe_status        (sched_fe_status),
    .sched_dp_info          (sched_dp_info),
    .seq_sched_rpt_valid    (seq_sched_rpt_valid),
    .seq_sched_rpt          (seq_sched_rpt),
    .pool_rsp               (pool_rsp),
    .src_arb_valid          (src_arb_valid),
    .seq_gs_start           (seq_gs_start),
    .seq_gs_chan            (seq_gs_chan),
    .seq_gs_next_step       (seq_gs_next_step),
    .gs_seq_done            (gs_seq_done),
    .gs_seq_all_issued      (gs_seq_all_issued),
    .gs_wq_valid            (gs_wq_valid),
    .gs_wq_entry            (gs_wq_entry),
    .wq_gs_ready            (wq_gs_ready),
    .wq_sched_retire_valid  (wq_sched_retire_valid),
    .wq_sched_retire_chan   (wq_sched_retire_chan),
    .wq_sched_retire_aborted(wq_sched_retire_aborted),
    .fifo_tmr_mismatch      (fifo_tmr_mismatch),
    .sched_tmr_mismatch     (sched_tmr_mismatch),
    .chk_tmr_mismatch       (chk_tmr_mismatch),
    .seq_tmr_mismatch       (seq_tmr_mismatch),
    .dp_tmr_mismatch        (dp_tmr_mismatch),
    .wq_tmr_mismatch        (wq_tmr_mismatch),
    .gs_tmr_mismatch        (gs_tmr_mismatch)
);
