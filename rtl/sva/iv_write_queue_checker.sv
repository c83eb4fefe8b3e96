// Write queue invariants: no overflow, entries leave in push order with their
// flags, writes wait for their grant, one credit per leaving entry.
module iv_write_queue_checker
  import iv_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  dp_wq_valid_i,
    input wq_entry_t                             dp_wq_entry_i,
    input logic                                  gs_wq_valid_i,
    input wq_entry_t                             gs_wq_entry_i,
    input logic                                  wq_gs_ready_o,
    input logic                                  wq_arb_valid_o,
    input pool_req_t                             wq_arb_req_o,
    input logic                                  arb_wq_grant_i,
    input logic                                  wq_seq_credit_o,
    input logic                                  wq_sched_retire_valid_o,
    input logic      [                ChanW-1:0] wq_sched_retire_chan_o,
    input logic                                  wq_sched_retire_aborted_o,
    input logic                                  wq_sched_write_valid_o,
    input logic      [                ChanW-1:0] wq_sched_write_chan_o,
    input logic      [                StepW-1:0] wq_sched_write_inc_o,
    input logic                                  wq_sched_flag_valid_o,
    input logic      [                ChanW-1:0] wq_sched_flag_chan_o,
    input logic      [                FlagW-1:0] wq_sched_flags_o,
    input logic                                  head_valid_q,
    input logic      [$clog2(WqDepth + 1) - 1:0] body_count_q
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

  // Entries held: the head register and the ring behind it.
  logic [$clog2(WqDepth + 1)-1:0] wq_level;
  assign wq_level = ($clog2(WqDepth + 1))'(head_valid_q) + body_count_q;

  // Reference queue, deeper than the design so an overflow shows up here.
  localparam int unsigned RefDepth = 2 * WqDepth;
  localparam int unsigned RefPtrW = $clog2(RefDepth);

  wq_entry_t               ref_slot_q     [RefDepth];
  logic      [RefPtrW-1:0] ref_rd_ptr_q;
  logic      [RefPtrW-1:0] ref_wr_ptr_q;
  logic      [  RefPtrW:0] ref_count_q;
  wq_entry_t               ref_head;
  logic                    ref_pop;
  // The entry pushed this cycle: the datapath's, else an accepted one of the
  // gather/scatter unit.
  logic                    ref_push;
  wq_entry_t               ref_push_entry;

  assign ref_push       = dp_wq_valid_i || (gs_wq_valid_i && wq_gs_ready_o);
  assign ref_push_entry = dp_wq_valid_i ? dp_wq_entry_i : gs_wq_entry_i;

  assign ref_head       = ref_slot_q[ref_rd_ptr_q];
  assign ref_pop        = (ref_count_q != '0) && (!ref_head.write || arb_wq_grant_i);

  always_ff @(posedge clk_i) begin
    if (ref_push) begin
      ref_slot_q[ref_wr_ptr_q] <= ref_push_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_rd_ptr_q <= '0;
      ref_wr_ptr_q <= '0;
      ref_count_q  <= '0;
    end else begin
      ref_rd_ptr_q <= ref_rd_ptr_q + RefPtrW'(ref_pop);
      ref_wr_ptr_q <= ref_wr_ptr_q + RefPtrW'(ref_push);
      ref_count_q  <= ref_count_q + (RefPtrW + 1)'(ref_push) - (RefPtrW + 1)'(ref_pop);
    end
  end

  // Twins of the formal properties (write_queue): a_level_matches
  // p_level_matches, a_request_in_order p_head_in_order, a_retire_in_order
  // and a_retire_fields p_retire_in_order, a_credit_per_leave and
  // a_no_credit_when_empty p_no_credit_when_empty and the credit bounds
  // (a credit returns only for an entry that leaves), a_no_overflow
  // p_credits_not_below_zero (a push never finds the queue full).
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (checks_off) ref_push |-> (wq_level < ($clog2(
      WqDepth + 1
  ))'(WqDepth)));

  a_ref_bound :
  assert property (@(posedge clk_i) disable iff (checks_off) ref_count_q <= (RefPtrW + 1)'(WqDepth));

  a_level_matches :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (RefPtrW + 1)'(wq_level) == ref_count_q);

  a_no_credit_when_empty :
  assert property (@(posedge clk_i) disable iff (checks_off)
      wq_seq_credit_o |-> (ref_count_q != '0) && (wq_level != '0));

  a_grant_needs_request :
  assert property (@(posedge clk_i) disable iff (checks_off) arb_wq_grant_i |-> wq_arb_valid_o);

  a_request_is_head_write :
  assert property (@(posedge clk_i) disable iff (checks_off)
      wq_arb_valid_o == ((ref_count_q != '0) && ref_head.write));

  a_request_in_order :
  assert property (@(posedge clk_i) disable iff (checks_off)
      wq_arb_valid_o |-> wq_arb_req_o.we && (wq_arb_req_o.addr == ref_head.addr) &&
      (wq_arb_req_o.wdata == ref_head.codeword));

  a_request_stable :
  assert property (@(posedge clk_i) disable iff (checks_off)
      wq_arb_valid_o && !arb_wq_grant_i |=> wq_arb_valid_o && $stable(
      wq_arb_req_o
  ));

  a_credit_per_leave :
  assert property (@(posedge clk_i) disable iff (checks_off) wq_seq_credit_o == ref_pop);

  a_retire_in_order :
  assert property (@(posedge clk_i) disable iff (checks_off)
      wq_sched_retire_valid_o == (ref_pop && ref_head.last));

  a_retire_fields :
  assert property (@(posedge clk_i) disable iff (checks_off)
      wq_sched_retire_valid_o |-> (wq_sched_retire_chan_o == ref_head.chan) &&
      (wq_sched_retire_aborted_o == ref_head.aborted));

  a_write_event :
  assert property (@(posedge clk_i) disable iff (checks_off)
      wq_sched_write_valid_o == (wq_arb_valid_o && arb_wq_grant_i));

  a_write_chan :
  assert property (@(posedge clk_i) disable iff (checks_off)
      wq_sched_write_valid_o |-> (wq_sched_write_chan_o == ref_head.chan) &&
      (wq_sched_write_inc_o == ref_head.wr_inc));

  a_flag_event :
  assert property (@(posedge clk_i) disable iff (checks_off)
      wq_sched_flag_valid_o == (ref_pop && (ref_head.flags != '0)));

  a_flag_fields :
  assert property (@(posedge clk_i) disable iff (checks_off)
      wq_sched_flag_valid_o |-> (wq_sched_flag_chan_o == ref_head.chan) &&
      (wq_sched_flags_o == ref_head.flags));

  // The datapath never waits: the second input is refused only while it pushes.
  a_gs_ready :
  assert property (@(posedge clk_i) disable iff (checks_off) wq_gs_ready_o == !dp_wq_valid_i);

  c_wq_full :
  cover property (@(posedge clk_i) disable iff (checks_off) wq_level == ($clog2(
      WqDepth + 1
  ))'(WqDepth));

  c_wq_no_write_leaves :
  cover property (@(posedge clk_i) disable iff (checks_off) wq_seq_credit_o && !wq_arb_valid_o);

  c_wq_write_waits :
  cover property (@(posedge clk_i) disable iff (checks_off) wq_arb_valid_o && !arb_wq_grant_i);

  c_wq_retire_aborted :
  cover property (@(posedge clk_i) disable iff (checks_off)
      wq_sched_retire_valid_o && wq_sched_retire_aborted_o);

  c_wq_push_pop :
  cover property (@(posedge clk_i) disable iff (checks_off) ref_push && wq_seq_credit_o);

  c_wq_gs_waits :
  cover property (@(posedge clk_i) disable iff (checks_off) gs_wq_valid_i && dp_wq_valid_i);

endmodule

bind iv_write_queue iv_write_queue_checker u_iv_write_queue_checker (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .dp_wq_valid_i            (dp_wq_valid_i),
    .dp_wq_entry_i            (dp_wq_entry_i),
    .gs_wq_valid_i            (gs_wq_valid_i),
    .gs_wq_entry_i            (gs_wq_entry_i),
    .wq_gs_ready_o            (wq_gs_ready_o),
    .wq_arb_valid_o           (wq_arb_valid_o),
    .wq_arb_req_o             (wq_arb_req_o),
    .arb_wq_grant_i           (arb_wq_grant_i),
    .wq_seq_credit_o          (wq_seq_credit_o),
    .wq_sched_retire_valid_o  (wq_sched_retire_valid_o),
    .wq_sched_retire_chan_o   (wq_sched_retire_chan_o),
    .wq_sched_retire_aborted_o(wq_sched_retire_aborted_o),
    .wq_sched_write_valid_o   (wq_sched_write_valid_o),
    .wq_sched_write_chan_o    (wq_sched_write_chan_o),
    .wq_sched_write_inc_o     (wq_sched_write_inc_o),
    .wq_sched_flag_valid_o    (wq_sched_flag_valid_o),
    .wq_sched_flag_chan_o     (wq_sched_flag_chan_o),
    .wq_sched_flags_o         (wq_sched_flags_o),
    .head_valid_q             (head_valid_q),
    .body_count_q             (body_count_q)
);
