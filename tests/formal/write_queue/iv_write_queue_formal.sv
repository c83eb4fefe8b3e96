// Formal wrapper of iv_write_queue: the sequencer's credit counter around the
// queue stays within 0 and the depth, and entries leave in push order (an
// arbitrary pushed entry is tracked to its exit).
module iv_write_queue_formal
  import iv_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    // Credit taken by a step or a gather/scatter write unit
    input logic      credit_take_i,
    input logic      dp_wq_valid_i,
    input wq_entry_t dp_wq_entry_i,
    input logic      gs_wq_valid_i,
    input wq_entry_t gs_wq_entry_i,
    input logic      arb_wq_grant_i,
    // Pick the entry pushed this cycle as the tracked one
    input logic      track_pick_i
);

  localparam int unsigned CountW = $clog2(WqDepth + 1) + 1;

  logic                  wq_gs_ready;
  logic                  wq_arb_valid;
  pool_req_t             wq_arb_req;
  logic                  wq_credit;
  logic                  retire_valid;
  logic      [ChanW-1:0] retire_chan;
  logic                  retire_aborted;
  logic                  write_valid;
  logic      [ChanW-1:0] write_chan;
  logic      [StepW-1:0] write_inc;
  logic                  flag_valid;
  logic      [ChanW-1:0] flag_chan;
  logic      [FlagW-1:0] flags;
  logic                  tmr_mismatch_unused;

  iv_write_queue dut (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .dp_wq_valid_i            (dp_wq_valid_i),
      .dp_wq_entry_i            (dp_wq_entry_i),
      .gs_wq_valid_i            (gs_wq_valid_i),
      .gs_wq_entry_i            (gs_wq_entry_i),
      .wq_gs_ready_o            (wq_gs_ready),
      .wq_arb_valid_o           (wq_arb_valid),
      .wq_arb_req_o             (wq_arb_req),
      .arb_wq_grant_i           (arb_wq_grant_i),
      .wq_seq_credit_o          (wq_credit),
      .wq_sched_retire_valid_o  (retire_valid),
      .wq_sched_retire_chan_o   (retire_chan),
      .wq_sched_retire_aborted_o(retire_aborted),
      .wq_sched_write_valid_o   (write_valid),
      .wq_sched_write_chan_o    (write_chan),
      .wq_sched_write_inc_o     (write_inc),
      .wq_sched_flag_valid_o    (flag_valid),
      .wq_sched_flag_chan_o     (flag_chan),
      .wq_sched_flags_o         (flags),
      .tmr_mismatch_o           (tmr_mismatch_unused)
  );

  // Credit model (iv_access_seq): WqDepth credits at reset, one taken per
  // step or write unit, one back per entry leaving the queue. In flight: taken
  // credits whose entry is still in the pipeline.
  logic                   push;
  wq_entry_t              push_entry;
  logic      [CountW-1:0] credits_q;
  logic      [CountW-1:0] in_flight_q;
  logic      [CountW-1:0] level_q;

  assign push       = dp_wq_valid_i || (gs_wq_valid_i && wq_gs_ready);
  assign push_entry = dp_wq_valid_i ? dp_wq_entry_i : gs_wq_entry_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q   <= CountW'(WqDepth);
      in_flight_q <= '0;
      level_q     <= '0;
    end else begin
      credits_q   <= credits_q - CountW'(credit_take_i) + CountW'(wq_credit);
      in_flight_q <= in_flight_q + CountW'(credit_take_i) - CountW'(push);
      level_q     <= level_q + CountW'(push) - CountW'(wq_credit);
    end
  end

  // Tracked entry: recorded at its push with the number of entries ahead of it.
  logic                   tracking_q;
  wq_entry_t              tracked_q;
  logic      [CountW-1:0] ahead_q;
  logic                   tracked_leaves;

  assign tracked_leaves = tracking_q && (ahead_q == '0) && wq_credit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      tracked_q  <= '0;
      ahead_q    <= '0;
    end else if (!tracking_q) begin
      if (push && track_pick_i) begin
        tracking_q <= 1'b1;
        tracked_q  <= push_entry;
        ahead_q    <= level_q - CountW'(wq_credit);
      end
    end else if (tracked_leaves) begin
      tracking_q <= 1'b0;
    end else if (wq_credit) begin
      ahead_q <= ahead_q - CountW'(1);
    end
  end

  logic [CountW-1:0] design_level;
  assign design_level = CountW'(dut.head_valid_q) + CountW'(dut.body_count_q);

  // The proof starts in reset.
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  // Environment: a credit is taken only while the counter is not zero, and an
  // entry is pushed only for a credit taken in an earlier cycle (iv_access_seq,
  // iv_lane_dp, iv_gs_unit); the gather/scatter entry holds until accepted.
  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!credit_take_i || (credits_q != '0));
      assume (!push || (in_flight_q != '0));
    end
  end

  // With the head entry at the port, its fields are the tracked entry's.
  logic head_matches;
  logic leave_matches;

  always_comb begin
    head_matches = (wq_arb_valid == tracked_q.write);
    if (tracked_q.write) begin
      head_matches = head_matches && (wq_arb_req.addr == tracked_q.addr) &&
          (wq_arb_req.wdata == tracked_q.codeword) && (wq_arb_req.tag.chan == tracked_q.chan) &&
          wq_arb_req.we;
    end
    leave_matches = (retire_valid == tracked_q.last) && (flag_valid == (tracked_q.flags != '0)) &&
        (write_valid == tracked_q.write);
    if (tracked_q.last) begin
      leave_matches = leave_matches && (retire_chan == tracked_q.chan) &&
          (retire_aborted == tracked_q.aborted);
    end
    if (tracked_q.flags != '0) begin
      leave_matches = leave_matches && (flag_chan == tracked_q.chan) && (flags == tracked_q.flags);
    end
    if (tracked_q.write) begin
      leave_matches = leave_matches && (write_chan == tracked_q.chan) &&
          (write_inc == tracked_q.wr_inc);
    end
  end

  always_comb begin
    if (rst_ni && !start_q) begin
      p_credits_not_below_zero : assert (!credits_q[CountW-1]);
      p_credits_not_above_depth : assert (credits_q <= CountW'(WqDepth));
      p_credits_account : assert ((credits_q + in_flight_q + level_q) == CountW'(WqDepth));
      p_level_matches : assert (design_level == level_q);
      p_no_credit_when_empty : assert (!wq_credit || (level_q != '0));
      p_head_in_order : assert (!(tracking_q && (ahead_q == '0)) || head_matches);
      p_retire_in_order : assert (!tracked_leaves || leave_matches);
      p_tracked_stays_queued : assert (!tracking_q || (ahead_q < level_q));
    end
  end

  // Inductive strengthening (k-induction): the ring's pointers and count are
  // consistent and the tracked entry sits where its position says.
  localparam int unsigned BodyDepth = WqDepth - 1;
  localparam int unsigned PtrW = $clog2(BodyDepth);

  logic [  PtrW:0] tracked_slot_sum;
  logic [PtrW-1:0] tracked_slot;
  logic [  PtrW:0] wr_ptr_sum;
  logic [PtrW-1:0] wr_ptr_expected;

  assign tracked_slot_sum = (PtrW + 1)'(dut.body_rd_ptr_q) + (PtrW + 1)'(ahead_q) - (PtrW + 1)'(1);
  assign tracked_slot = (tracked_slot_sum >= (PtrW + 1)'(BodyDepth)) ?
      PtrW'(tracked_slot_sum - (PtrW + 1)'(BodyDepth)) : PtrW'(tracked_slot_sum);
  assign wr_ptr_sum = (PtrW + 1)'(dut.body_rd_ptr_q) + (PtrW + 1)'(dut.body_count_q);
  assign wr_ptr_expected = (wr_ptr_sum >= (PtrW + 1)'(BodyDepth)) ?
      PtrW'(wr_ptr_sum - (PtrW + 1)'(BodyDepth)) : PtrW'(wr_ptr_sum);

  logic head_holds_tracked;
  logic body_holds_tracked;

  assign head_holds_tracked = dut.head_valid_q && (dut.head_ctl_q.write == tracked_q.write) &&
      (dut.head_ctl_q.last == tracked_q.last) && (dut.head_ctl_q.aborted == tracked_q.aborted) &&
      (dut.head_ctl_q.flags == tracked_q.flags) && (dut.head_ctl_q.wr_inc == tracked_q.wr_inc) &&
      (dut.head_ctl_q.chan == tracked_q.chan) && (dut.head_ctl_q.addr == tracked_q.addr) &&
      (dut.head_codeword_q == tracked_q.codeword);

  always_comb begin
    body_holds_tracked = 1'b0;
    for (int slot = 0; slot < BodyDepth; slot++) begin
      if (tracked_slot == PtrW'(slot)) begin
        body_holds_tracked = (dut.body_ctl_q[slot].write == tracked_q.write) &&
            (dut.body_ctl_q[slot].last == tracked_q.last) &&
            (dut.body_ctl_q[slot].aborted == tracked_q.aborted) &&
            (dut.body_ctl_q[slot].flags == tracked_q.flags) &&
            (dut.body_ctl_q[slot].wr_inc == tracked_q.wr_inc) &&
            (dut.body_ctl_q[slot].chan == tracked_q.chan) &&
            (dut.body_ctl_q[slot].addr == tracked_q.addr) &&
            (dut.body_codeword_q[slot] == tracked_q.codeword);
      end
    end
  end

  always_comb begin
    if (rst_ni && !start_q) begin
      p_inv_ring_count : assert (dut.body_count_q <= 4'(BodyDepth));
      p_inv_ring_pointers :
      assert ((dut.body_rd_ptr_q < PtrW'(BodyDepth)) && (dut.body_wr_ptr_q == wr_ptr_expected));
      p_inv_head_before_ring : assert (dut.head_valid_q || (dut.body_count_q == '0));
      p_inv_in_flight : assert (in_flight_q <= CountW'(WqDepth));
      p_inv_tracked_place :
      assert (!tracking_q || ((ahead_q == '0) ? head_holds_tracked : body_holds_tracked));
    end
  end

endmodule
