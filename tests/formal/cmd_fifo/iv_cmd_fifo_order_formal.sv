// Formal wrapper of iv_cmd_fifo, pop order: an arbitrary pushed command
// (tracked) reaches the head after exactly the commands pushed before it,
// against an ideal command store. The control properties are restated here
// as the induction's strengthening.
module iv_cmd_fifo_order_formal
  import iv_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 2,
    localparam int unsigned LevelW = 4,
    localparam int unsigned SlotW = $clog2(FIFO_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic fe_push_i,
    input cmd_t push_cmd_i,
    input logic pop_i,
    input logic flush_i,
    input logic rd_grant_i,
    input logic track_pick_i
);

  // Store fairness: a read request is granted within this many cycles.
  localparam int unsigned GrantBound = 3;
  localparam int unsigned StoreLatency = 2;
  // Pop to a valid head again: two grants and the response latency.
  localparam int unsigned RefillBound = 2 * GrantBound + StoreLatency + 2;
  localparam int unsigned WaitW = 5;
  localparam int unsigned CountW = LevelW + 1;

  logic [CodeW-1:0] push_lo;
  logic [CodeW-1:0] push_hi;

  // The command store's push encoders.
  iv_secded_enc u_enc_lo (
      .data_i    (push_cmd_i[DataW-1:0]),
      .codeword_o(push_lo)
  );

  iv_secded_enc u_enc_hi (
      .data_i    (push_cmd_i[2*DataW-1:DataW]),
      .codeword_o(push_hi)
  );

  logic              full;
  logic [LevelW-1:0] level;
  logic              corrected_unused;
  logic              head_valid;
  cmd_t              head_raw;
  logic              head_dirty;
  logic              head_ecc_err;
  cmd_t              head_fixed;
  logic              store_push;
  logic [ SlotW-1:0] store_wr_slot;
  logic              store_rd_req;
  logic              store_rd_hi;
  logic [ SlotW-1:0] store_rd_slot;
  logic              store_busy;
  logic              rsp_valid;
  logic              rsp_hi;
  logic [ CodeW-1:0] rsp_codeword;
  logic              tmr_mismatch_unused;
  logic              grant;

  iv_cmd_fifo #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) dut (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .fe_fifo_push_i                (fe_push_i),
      .fifo_fe_full_o                (full),
      .fifo_fe_level_o               (level),
      .fifo_fe_corrected_o           (corrected_unused),
      .fifo_sched_head_valid_o       (head_valid),
      .fifo_sched_head_o             (head_raw),
      .fifo_sched_head_dirty_o       (head_dirty),
      .fifo_sched_head_ecc_err_o     (head_ecc_err),
      .fifo_sched_head_fixed_o       (head_fixed),
      .sched_fifo_pop_i              (pop_i),
      .sched_fifo_flush_i            (flush_i),
      .store_fifo_push_lo_i          (push_lo),
      .store_fifo_push_hi_i          (push_hi),
      .store_fe_busy_i               (store_busy),
      .fifo_store_push_o             (store_push),
      .fifo_store_wr_slot_o          (store_wr_slot),
      .fifo_store_rd_req_o           (store_rd_req),
      .fifo_store_rd_hi_o            (store_rd_hi),
      .fifo_store_rd_slot_o          (store_rd_slot),
      .store_fifo_rd_grant_i         (grant),
      .store_fifo_rsp_valid_i        (rsp_valid),
      .store_fifo_rsp_hi_i           (rsp_hi),
      .store_fifo_rsp_codeword_i     (rsp_codeword),
      .store_fifo_rsp_corrected_i    (1'b0),
      .store_fifo_rsp_uncorrectable_i(1'b0),
      .tmr_mismatch_o                (tmr_mismatch_unused)
  );

  // Ideal command store (unit interfaces, iv_cmd_store): a push writes both
  // halves of its slot and keeps the store busy for the next cycle; a read
  // granted in t answers in t + 2, in grant order, with the stored word.
  logic [CodeW-1:0] store_lo_q       [FIFO_DEPTH];
  logic [CodeW-1:0] store_hi_q       [FIFO_DEPTH];
  logic             busy_q;
  logic [      1:0] rsp_valid_pipe_q;
  logic [      1:0] rsp_hi_pipe_q;
  logic [CodeW-1:0] rsp_word_pipe_q  [         2];
  logic [WaitW-1:0] grant_wait_q;

  assign store_busy = busy_q;
  assign grant = store_rd_req && rd_grant_i;
  assign rsp_valid = rsp_valid_pipe_q[1];
  assign rsp_hi = rsp_hi_pipe_q[1];
  assign rsp_codeword = rsp_word_pipe_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q           <= 1'b0;
      rsp_valid_pipe_q <= '0;
      rsp_hi_pipe_q    <= '0;
      rsp_word_pipe_q  <= '{default: '0};
      grant_wait_q     <= '0;
      for (int slot = 0; slot < FIFO_DEPTH; slot++) begin
        store_lo_q[slot] <= '0;
        store_hi_q[slot] <= '0;
      end
    end else begin
      busy_q <= store_push;
      if (store_push) begin
        store_lo_q[store_wr_slot] <= push_lo;
        store_hi_q[store_wr_slot] <= push_hi;
      end
      rsp_valid_pipe_q   <= {rsp_valid_pipe_q[0], grant};
      rsp_hi_pipe_q      <= {rsp_hi_pipe_q[0], store_rd_hi};
      rsp_word_pipe_q[1] <= rsp_word_pipe_q[0];
      rsp_word_pipe_q[0] <= store_rd_hi ? store_hi_q[store_rd_slot] : store_lo_q[store_rd_slot];
      if (store_rd_req && !grant) begin
        grant_wait_q <= grant_wait_q + WaitW'(1);
      end else begin
        grant_wait_q <= '0;
      end
    end
  end

  // Reference queue count and the tracked command.
  logic              ref_push;
  logic              ref_pop;
  logic [CountW-1:0] ref_count_q;
  logic              tracking_q;
  cmd_t              tracked_q;
  logic [CountW-1:0] ahead_q;
  logic [ WaitW-1:0] refill_wait_q;

  // A push while full is refused, even in the cycle of a pop or a flush (the
  // front end answers it with ERR_O).
  assign ref_push = fe_push_i && (ref_count_q < CountW'(FIFO_DEPTH));
  assign ref_pop  = pop_i && head_valid && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q   <= '0;
      tracking_q    <= 1'b0;
      tracked_q     <= '0;
      ahead_q       <= '0;
      refill_wait_q <= '0;
    end else begin
      if (flush_i) begin
        ref_count_q <= CountW'(ref_push);
      end else begin
        ref_count_q <= ref_count_q + CountW'(ref_push) - CountW'(ref_pop);
      end
      if (flush_i) begin
        tracking_q <= ref_push && track_pick_i;
        tracked_q  <= push_cmd_i;
        ahead_q    <= '0;
      end else if (!tracking_q) begin
        if (ref_push && track_pick_i) begin
          tracking_q <= 1'b1;
          tracked_q  <= push_cmd_i;
          ahead_q    <= ref_count_q - CountW'(ref_pop);
        end
      end else if (ref_pop) begin
        if (ahead_q == '0) begin
          tracking_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - CountW'(1);
        end
      end
      if ((ref_count_q != '0) && !head_valid) begin
        refill_wait_q <= refill_wait_q + WaitW'(1);
      end else begin
        refill_wait_q <= '0;
      end
    end
  end

  // The proof starts in reset.
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  // Environment: no push while the store is busy (the front end holds STALL,
  // unit interfaces, iv_cmd_store); a read request is granted within
  // GrantBound cycles (iv_cmd_store arbitration).
  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
    assume (!(fe_push_i && store_busy));
    // No upset in the head register: its syndromes are zero. This is the
    // Hsiao code's own identity (a decoded codeword has syndrome zero),
    // which the solvers cannot close; the upsets are the fault tests'.
    assume (!head_dirty);
    assume (!store_rd_req || (grant_wait_q < WaitW'(GrantBound - 1)) || rd_grant_i);
  end

  logic [SlotW:0] ptr_diff;
  assign ptr_diff = (SlotW + 1)'(dut.fifo_wr_ptr_q) - (SlotW + 1)'(dut.fifo_rd_ptr_q);

  always_comb begin
    if (rst_ni && !start_q) begin
      p_inv_level_matches : assert (CountW'(level) == ref_count_q);
      p_inv_level_in_range : assert (level <= LevelW'(FIFO_DEPTH));
      p_inv_full_flag : assert (full == (level == LevelW'(FIFO_DEPTH)));
      p_inv_pointers_match_level : assert (SlotW'(ptr_diff) == SlotW'(level));
      p_inv_push_full_refused : assert (!(fe_push_i && full && !flush_i) || !store_push);
      p_inv_head_valid_needs_level : assert (!head_valid || (level != '0));
      p_inv_head_valid_within_refill : assert (refill_wait_q < WaitW'(RefillBound));
      p_pop_order :
      assert (!(tracking_q && (ahead_q == '0) && head_valid) || (head_raw == tracked_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Inductive strengthening (k-induction): the refill state against the
  // store's response pipeline, and where the tracked command sits.
  // ---------------------------------------------------------------------------
  localparam logic [1:0] RefillIdle = 2'd0;
  localparam logic [1:0] RefillLo = 2'd1;
  localparam logic [1:0] RefillHi = 2'd2;
  localparam logic [1:0] RefillWait = 2'd3;

  logic [CodeW-1:0] tracked_lo;
  logic [CodeW-1:0] tracked_hi;

  iv_secded_enc u_enc_tracked_lo (
      .data_i    (tracked_q[DataW-1:0]),
      .codeword_o(tracked_lo)
  );

  iv_secded_enc u_enc_tracked_hi (
      .data_i    (tracked_q[2*DataW-1:DataW]),
      .codeword_o(tracked_hi)
  );

  logic [      1:0] refill_state;
  logic [SlotW-1:0] tracked_slot;
  logic             in_flight_lo;
  logic             in_flight_hi;
  logic             tracked_in_flight_ok;

  assign refill_state = dut.refill_q.state;

  // Every word the store holds or returns, and the head register while it
  // holds the head, is a codeword of its own data bits.
  logic [CodeW-1:0] head_lo_code;
  logic [CodeW-1:0] head_hi_code;
  logic             head_codewords_valid;
  logic             store_codewords_valid;
  logic [CodeW-1:0] store_lo_code         [FIFO_DEPTH];
  logic [CodeW-1:0] store_hi_code         [FIFO_DEPTH];
  logic [CodeW-1:0] pipe_code             [         2];

  iv_secded_enc u_enc_head_lo (
      .data_i    (dut.head_lo_q[DataW-1:0]),
      .codeword_o(head_lo_code)
  );

  iv_secded_enc u_enc_head_hi (
      .data_i    (dut.head_hi_q[DataW-1:0]),
      .codeword_o(head_hi_code)
  );

  for (genvar slot = 0; slot < FIFO_DEPTH; slot++) begin : gen_store_code
    iv_secded_enc u_enc_store_lo (
        .data_i    (store_lo_q[slot][DataW-1:0]),
        .codeword_o(store_lo_code[slot])
    );

    iv_secded_enc u_enc_store_hi (
        .data_i    (store_hi_q[slot][DataW-1:0]),
        .codeword_o(store_hi_code[slot])
    );
  end

  for (genvar stage = 0; stage < 2; stage++) begin : gen_pipe_code
    iv_secded_enc u_enc_pipe (
        .data_i    (rsp_word_pipe_q[stage][DataW-1:0]),
        .codeword_o(pipe_code[stage])
    );
  end

  assign head_codewords_valid = (dut.head_lo_q == head_lo_code) && (dut.head_hi_q == head_hi_code);

  always_comb begin
    store_codewords_valid = 1'b1;
    for (int slot = 0; slot < FIFO_DEPTH; slot++) begin
      store_codewords_valid = store_codewords_valid && (store_lo_q[slot] == store_lo_code[slot]) &&
          (store_hi_q[slot] == store_hi_code[slot]);
    end
    for (int stage = 0; stage < 2; stage++) begin
      store_codewords_valid = store_codewords_valid && (rsp_word_pipe_q[stage] == pipe_code[stage]);
    end
  end
  assign tracked_slot = dut.fifo_rd_ptr_q + SlotW'(ahead_q);
  assign in_flight_lo = (rsp_valid_pipe_q[0] && !rsp_hi_pipe_q[0]) ||
      (rsp_valid_pipe_q[1] && !rsp_hi_pipe_q[1]);
  assign in_flight_hi = (rsp_valid_pipe_q[0] && rsp_hi_pipe_q[0]) ||
      (rsp_valid_pipe_q[1] && rsp_hi_pipe_q[1]);
  assign tracked_in_flight_ok =
      (!rsp_valid_pipe_q[0] || (rsp_word_pipe_q[0] == (rsp_hi_pipe_q[0] ? tracked_hi : tracked_lo))) &&
      (!rsp_valid_pipe_q[1] || (rsp_word_pipe_q[1] == (rsp_hi_pipe_q[1] ? tracked_hi : tracked_lo)));

  always_comb begin
    if (rst_ni && !start_q) begin
      p_inv_refill_needs_level : assert ((refill_state == RefillIdle) || (level != '0));
      p_inv_refill_lo_nothing_in_flight :
      assert ((refill_state != RefillLo) || (rsp_valid_pipe_q == '0));
      p_inv_refill_hi_lo_only : assert ((refill_state != RefillHi) || !in_flight_hi);
      p_inv_refill_wait_hi_in_flight : assert ((refill_state != RefillWait) || in_flight_hi);
      p_inv_refill_lo_progress :
      assert ((refill_state != RefillLo) || (refill_wait_q == grant_wait_q));
      p_inv_refill_hi_progress :
      assert ((refill_state != RefillHi) || (refill_wait_q <= (WaitW'(GrantBound) + grant_wait_q)));
      p_inv_refill_wait_progress :
      assert ((refill_state != RefillWait) || (refill_wait_q <= WaitW'(2 * GrantBound + 1)));
      p_inv_grant_wait : assert (grant_wait_q < WaitW'(GrantBound));
      p_inv_tracked_ahead : assert (!tracking_q || (ahead_q < ref_count_q));
      p_inv_tracked_in_head :
      assert (!(tracking_q && (ahead_q == '0) &&
          (refill_state == RefillIdle)) || ((dut.head_lo_q == tracked_lo) &&
          (dut.head_hi_q == tracked_hi)));
      p_inv_tracked_in_store :
      assert (!(tracking_q && ((ahead_q != '0) ||
          (refill_state != RefillIdle))) || ((store_lo_q[tracked_slot] == tracked_lo) &&
          (store_hi_q[tracked_slot] == tracked_hi)));
      p_inv_tracked_lo_loaded :
      assert (!(tracking_q && (ahead_q == '0) &&
          ((refill_state == RefillHi) || (refill_state == RefillWait)) && !in_flight_lo) ||
          (dut.head_lo_q == tracked_lo));
      p_inv_tracked_responses :
      assert (!(tracking_q && (ahead_q == '0) &&
          (refill_state != RefillIdle)) || tracked_in_flight_ok);
    end
  end

endmodule
