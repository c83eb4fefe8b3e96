// Formal wrapper of iv_port_arb with the write queue and the credit rules of
// its producers, for the premise of the bus window bound: while a bus window
// request waits, nothing refills the write queue, so it is granted at most
// WqDepth times in one wait and then asks for nothing more. Every other
// requester and init_done are free.
module iv_port_arb_wq_formal
  import iv_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   init_done_i,
    // Free requesters: all but the write queue
    input logic      [NumSrc-1:0] free_valid_i,
    input pool_req_t              free_req_i    [NumSrc],
    // Write-queue producers: a sequencer step takes a credit with its first
    // read and its entry follows its last read's grant (lane datapath); a
    // gather/scatter write unit takes a credit at its commit and its entry
    // follows at any later time; an aborted open step gives its credit back.
    input logic                   seq_take_i,
    input logic                   seq_step_end_i,
    input logic                   seq_refund_i,
    input logic                   gs_take_i,
    input logic                   dp_wq_valid_i,
    input wq_entry_t              dp_wq_entry_i,
    input logic                   gs_wq_valid_i,
    input wq_entry_t              gs_wq_entry_i
);

  localparam int unsigned CountW = $clog2(WqDepth + 1) + 1;

  logic        [NumSrc-1:0] src_valid;
  pool_req_t                src_req           [NumSrc];
  logic        [NumSrc-1:0] src_grant;
  pool_grant_t              pool_grant_unused;

  iv_port_arb dut (
      .src_arb_valid_i (src_valid),
      .src_arb_req_i   (src_req),
      .init_done_i     (init_done_i),
      .arb_src_grant_o (src_grant),
      .arb_pool_grant_o(pool_grant_unused)
  );

  logic             wq_gs_ready;
  logic             wq_credit;
  logic             wq_retire_valid_unused;
  logic [ChanW-1:0] wq_retire_chan_unused;
  logic             wq_retire_aborted_unused;
  logic             wq_write_valid_unused;
  logic [ChanW-1:0] wq_write_chan_unused;
  logic [StepW-1:0] wq_write_inc_unused;
  logic             wq_flag_valid_unused;
  logic [ChanW-1:0] wq_flag_chan_unused;
  logic [FlagW-1:0] wq_flags_unused;
  logic             wq_tmr_mismatch_unused;

  iv_write_queue u_write_queue (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .dp_wq_valid_i            (dp_wq_valid_i),
      .dp_wq_entry_i            (dp_wq_entry_i),
      .gs_wq_valid_i            (gs_wq_valid_i),
      .gs_wq_entry_i            (gs_wq_entry_i),
      .wq_gs_ready_o            (wq_gs_ready),
      .wq_arb_valid_o           (src_valid[SRC_WQ]),
      .wq_arb_req_o             (src_req[SRC_WQ]),
      .arb_wq_grant_i           (src_grant[SRC_WQ]),
      .wq_seq_credit_o          (wq_credit),
      .wq_sched_retire_valid_o  (wq_retire_valid_unused),
      .wq_sched_retire_chan_o   (wq_retire_chan_unused),
      .wq_sched_retire_aborted_o(wq_retire_aborted_unused),
      .wq_sched_write_valid_o   (wq_write_valid_unused),
      .wq_sched_write_chan_o    (wq_write_chan_unused),
      .wq_sched_write_inc_o     (wq_write_inc_unused),
      .wq_sched_flag_valid_o    (wq_flag_valid_unused),
      .wq_sched_flag_chan_o     (wq_flag_chan_unused),
      .wq_sched_flags_o         (wq_flags_unused),
      .tmr_mismatch_o           (wq_tmr_mismatch_unused)
  );

  for (genvar src = 0; src < NumSrc; src++) begin : gen_free_src
    if (src != SRC_WQ) begin : gen_free
      assign src_valid[src] = free_valid_i[src];
      assign src_req[src]   = free_req_i[src];
    end
  end

  // Credit model (iv_access_seq): WqDepth credits at reset, one back per
  // entry leaving the queue. A sequencer step holds its credit open until
  // its last read is granted (one request register: one open step), then its
  // entry is due from the lane datapath; a gather/scatter unit's entry is due
  // from its commit.
  logic              seq_close;
  logic              seq_refund;
  logic              gs_push;
  logic [CountW-1:0] credits_q;
  logic              seq_open_q;
  logic [CountW-1:0] seq_due_q;
  logic [CountW-1:0] gs_due_q;

  assign seq_close  = seq_open_q && src_grant[SRC_CMD] && seq_step_end_i;
  assign seq_refund = seq_open_q && !seq_close && seq_refund_i;
  assign gs_push    = gs_wq_valid_i && wq_gs_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q  <= CountW'(WqDepth);
      seq_open_q <= 1'b0;
      seq_due_q  <= '0;
      gs_due_q   <= '0;
    end else begin
      credits_q <= credits_q - CountW'(seq_take_i) - CountW'(gs_take_i) + CountW'(wq_credit) +
          CountW'(seq_refund);
      seq_open_q <= seq_take_i || (seq_open_q && !seq_close && !seq_refund);
      seq_due_q <= seq_due_q + CountW'(seq_close) - CountW'(dp_wq_valid_i);
      gs_due_q <= gs_due_q + CountW'(gs_take_i) - CountW'(gs_push);
    end
  end

  // Write-queue grants in the current bus window wait (the cycles the
  // request stands ungranted after zeroize).
  logic              bus_waiting;
  logic [CountW-1:0] bus_wait_wq_q;

  assign bus_waiting = init_done_i && src_valid[SRC_BUS] && !src_grant[SRC_BUS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_wait_wq_q <= '0;
    end else if (!bus_waiting) begin
      bus_wait_wq_q <= '0;
    end else if (src_grant[SRC_WQ] && (bus_wait_wq_q != '1)) begin
      bus_wait_wq_q <= bus_wait_wq_q + CountW'(1);
    end
  end

  // The proof starts in reset.
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  // Environment (iv_access_seq, iv_lane_dp, iv_gs_unit): one credit taker a
  // cycle, only with a credit free; a sequencer step opens only once the
  // previous one has closed; an entry only for a credit whose entry is due.
  // A gather/scatter unit commits only while no bus window request stands
  // (p_no_take_while_window_req, proved on the unit in this folder).
  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!(seq_take_i && gs_take_i));
      assume (!seq_take_i || ((credits_q != '0) && (!seq_open_q || seq_close)));
      assume (!(seq_refund_i && seq_take_i));
      assume (!gs_take_i || ((credits_q != '0) && !src_valid[SRC_BUS]));
      assume (!dp_wq_valid_i || (seq_due_q != '0));
      assume (!gs_wq_valid_i || (gs_due_q != '0));
    end
  end

  // The premise of the bus bound: in one wait the write queue is granted at
  // most WqDepth times, and after that many it asks for nothing.
  always_comb begin
    if (rst_ni && !start_q) begin
      p_bus_wait_wq_writes : assert (bus_wait_wq_q <= CountW'(WqDepth));
      p_bus_wait_wq_drained :
      assert (!(init_done_i && src_valid[SRC_BUS] && (bus_wait_wq_q == CountW'(WqDepth))) ||
              !src_valid[SRC_WQ]);
    end
  end

  // Inductive strengthening (k-induction): every credit is free, open, due
  // or an entry in the queue; in a wait the grants so far and the entries
  // still to come never exceed the depth (nothing refills the queue); the
  // queue's ring is consistent (as in the write queue's own proof).
  localparam int unsigned BodyDepth = WqDepth - 1;
  localparam int unsigned PtrW = $clog2(BodyDepth);
  // Sums of five counters: wide enough never to wrap.
  localparam int unsigned SumW = CountW + 3;

  logic [CountW-1:0] level;
  logic [PtrW:0] wr_ptr_sum;
  logic [PtrW-1:0] wr_ptr_expected;

  assign level = CountW'(u_write_queue.head_valid_q) + CountW'(u_write_queue.body_count_q);
  assign wr_ptr_sum = (PtrW + 1)'(u_write_queue.body_rd_ptr_q) +
      (PtrW + 1)'(u_write_queue.body_count_q);
  assign wr_ptr_expected = (wr_ptr_sum >= (PtrW + 1)'(BodyDepth)) ?
      PtrW'(wr_ptr_sum - (PtrW + 1)'(BodyDepth)) : PtrW'(wr_ptr_sum);

  always_comb begin
    if (rst_ni && !start_q) begin
      p_inv_credits_account :
      assert ((SumW'(credits_q) + SumW'(seq_open_q) + SumW'(seq_due_q) + SumW'(gs_due_q) +
               SumW'(level)) == SumW'(WqDepth));
      p_inv_wait_no_refill :
      assert ((SumW'(bus_wait_wq_q) + SumW'(seq_due_q) + SumW'(gs_due_q) + SumW'(level)) <=
              SumW'(WqDepth));
      p_inv_ring_count : assert (u_write_queue.body_count_q <= 4'(BodyDepth));
      p_inv_ring_pointers :
      assert ((u_write_queue.body_rd_ptr_q < PtrW'(BodyDepth)) &&
              (u_write_queue.body_wr_ptr_q == wr_ptr_expected));
      p_inv_head_before_ring :
      assert (u_write_queue.head_valid_q || (u_write_queue.body_count_q == '0));
    end
  end

endmodule
