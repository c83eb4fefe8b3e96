// Bound checker of iv_cmd_fifo: no push while full or into a busy store, no
// pop without a valid head, the level follows pushes minus pops, the head is
// the oldest pushed command (raw bits when clean, corrected bits unless
// uncorrectable), a correctable head is reported once, a cycle later, and
// store responses arrive only while a refill waits for them.
module iv_cmd_fifo_checker
  import iv_pkg::*;
#(
    parameter  int unsigned FIFO_DEPTH = 4,
    localparam int unsigned LevelW     = 4
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              fe_fifo_push_i,
    input logic              fifo_fe_full_o,
    input logic [LevelW-1:0] fifo_fe_level_o,
    input logic              fifo_fe_corrected_o,
    input logic              fifo_sched_head_valid_o,
    input cmd_t              fifo_sched_head_o,
    input logic              fifo_sched_head_dirty_o,
    input logic              fifo_sched_head_ecc_err_o,
    input cmd_t              fifo_sched_head_fixed_o,
    input logic              sched_fifo_pop_i,
    input logic              sched_fifo_flush_i,
    input logic              store_fe_busy_i,
    // Data bits of the store's push encoders: the pushed command
    input logic [ DataW-1:0] push_lo_data,
    input logic [ DataW-1:0] push_hi_data,
    input logic              store_fifo_rsp_valid_i,
    input logic              store_fifo_rsp_hi_i,
    // Internal: the head register takes a push this cycle; refill state
    input logic              head_free,
    input logic [       1:0] refill_state
);

  localparam logic [1:0] RefillIdle = 2'd0;
  localparam logic [1:0] RefillHi = 2'd2;
  localparam logic [1:0] RefillWait = 2'd3;

  logic armed_unused;
  logic checks_off;

  // Checks run once a clock edge has seen the reset.
  iv_sva_arm u_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .armed_o     (armed_unused),
      .checks_off_o(checks_off)
  );

  // ---------------------------------------------------------------------------
  // Reference queue: counts accepted pushes and pops, keeps the commands
  // ---------------------------------------------------------------------------
  int unsigned model_level_q;
  int unsigned model_first_q;
  cmd_t model_entry_q[FIFO_DEPTH];
  logic model_push;
  logic model_pop;
  logic model_head_free;
  int unsigned model_next_level;
  int unsigned model_next_first;
  int unsigned model_push_slot;
  cmd_t model_push_cmd;

  // The push as it reaches the FIFO: the data bits of the store's encoders.
  assign model_push_cmd = cmd_t'({push_hi_data, push_lo_data});

  assign model_pop = sched_fifo_pop_i && fifo_sched_head_valid_o && !sched_fifo_flush_i;
  assign model_head_free = sched_fifo_flush_i || (model_level_q == 0) ||
      ((model_level_q == 1) && model_pop);
  assign model_push = fe_fifo_push_i && (model_level_q < FIFO_DEPTH) &&
      (model_head_free || !store_fe_busy_i);

  always_comb begin
    model_push_slot  = (model_first_q + model_level_q) % FIFO_DEPTH;
    model_next_first = model_first_q;
    model_next_level = model_level_q;
    if (sched_fifo_flush_i) begin
      // The entries go; a push in the same cycle becomes the only entry.
      model_next_first = model_push_slot;
      model_next_level = model_push ? 1 : 0;
    end else begin
      if (model_pop) begin
        model_next_first = (model_first_q + 1) % FIFO_DEPTH;
        model_next_level = model_next_level - 1;
      end
      if (model_push) begin
        model_next_level = model_next_level + 1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_level_q <= 0;
      model_first_q <= 0;
    end else begin
      model_level_q <= model_next_level;
      model_first_q <= model_next_first;
    end
  end

  always_ff @(posedge clk_i) begin
    if (model_push) begin
      model_entry_q[$clog2(FIFO_DEPTH)'(model_push_slot)] <= model_push_cmd;
    end
  end

  cmd_t model_head;

  assign model_head = model_entry_q[$clog2(FIFO_DEPTH)'(model_first_q)];

  logic head_correctable;

  assign head_correctable = fifo_sched_head_valid_o && fifo_sched_head_dirty_o &&
      !fifo_sched_head_ecc_err_o;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (checks_off) !(fe_fifo_push_i && fifo_fe_full_o));

  // The front end holds the bus while the store's push buffer is busy; the
  // FIFO ignores a push into the store it lets through.
  a_no_store_push_while_busy :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !(fe_fifo_push_i && !fifo_fe_full_o && !head_free && store_fe_busy_i));

  a_no_pop_without_head :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !(sched_fifo_pop_i && !fifo_sched_head_valid_o));

  a_level_is_pushes_minus_pops :
  assert property (@(posedge clk_i) disable iff (checks_off)
      int'(fifo_fe_level_o) == model_level_q);

  a_full_flag :
  assert property (@(posedge clk_i) disable iff (checks_off)
      fifo_fe_full_o == (int'(fifo_fe_level_o) == FIFO_DEPTH));

  a_valid_needs_entries :
  assert property (@(posedge clk_i) disable iff (checks_off)
      fifo_sched_head_valid_o |-> (fifo_fe_level_o != '0));

  // A push into an empty FIFO is the head in the next cycle, as before the
  // store: it goes straight into the head register.
  a_push_to_empty_is_head_next_cycle :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (fe_fifo_push_i && (fifo_fe_level_o == '0)) |=> fifo_sched_head_valid_o);

  // The corrected head equals the command pushed, unless the entry holds an
  // uncorrectable error, which the scheduler turns into CMD_ECC; a clean
  // head's raw bits equal it too.
  a_fixed_head_in_order :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (fifo_sched_head_valid_o && !fifo_sched_head_ecc_err_o) |->
      (fifo_sched_head_fixed_o == model_head));

  a_raw_head_in_order :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (fifo_sched_head_valid_o && !fifo_sched_head_dirty_o) |-> (fifo_sched_head_o == model_head));

  a_ecc_err_is_dirty :
  assert property (@(posedge clk_i) disable iff (checks_off)
      fifo_sched_head_ecc_err_o |-> fifo_sched_head_dirty_o);

  // A correctable head that stays (written back) or leaves by a pop is
  // reported in the next cycle; a flushed one is not.
  a_corrected_reported :
  assert property (@(posedge clk_i) disable iff (checks_off)
      head_correctable && !sched_fifo_flush_i |=> fifo_fe_corrected_o);

  // Store responses for this FIFO come only while a refill waits for them,
  // or within two cycles of a flush that cut the refill short.
  a_response_expected :
  assert property (@(posedge clk_i) disable iff (checks_off)
      store_fifo_rsp_valid_i |-> ((refill_state == RefillWait) ||
      (!store_fifo_rsp_hi_i && (refill_state == RefillHi)) ||
      $past(
      sched_fifo_flush_i
  ) || $past(
      sched_fifo_flush_i, 2
  )));

  a_refill_only_with_entries :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (refill_state != RefillIdle) |-> (fifo_fe_level_o != '0));

  c_corrected_at_write_back :
  cover property (@(posedge clk_i) disable iff (checks_off)
      head_correctable && !sched_fifo_pop_i && !sched_fifo_flush_i ##1 fifo_fe_corrected_o);

  c_corrected_at_pop :
  cover property (@(posedge clk_i) disable iff (checks_off)
      head_correctable && sched_fifo_pop_i && !sched_fifo_flush_i ##1 fifo_fe_corrected_o);

  c_refill_flushed :
  cover property (@(posedge clk_i) disable iff (checks_off)
      (refill_state != RefillIdle) && sched_fifo_flush_i);

  c_full :
  cover property (@(posedge clk_i) disable iff (checks_off) fifo_fe_full_o);

  c_push_and_pop :
  cover property (@(posedge clk_i) disable iff (checks_off)
      fe_fifo_push_i && sched_fifo_pop_i && fifo_sched_head_valid_o);

  c_flush_and_push :
  cover property (@(posedge clk_i) disable iff (checks_off) sched_fifo_flush_i && fe_fifo_push_i);

  c_head_ecc_err :
  cover property (@(posedge clk_i) disable iff (checks_off)
      fifo_sched_head_valid_o && fifo_sched_head_ecc_err_o);


  // ---------------------------------------------------------------------------
  // Twins of the formal properties (cmd_fifo)
  // ---------------------------------------------------------------------------
  // a_level_is_pushes_minus_pops twins p_level_matches; a_full_flag
  // p_full_flag; a_no_push_when_full p_push_full_refused; a_valid_needs_entries
  // p_head_valid_needs_level; a_fixed_head_in_order and a_raw_head_in_order
  // p_pop_order; a_refill_only_with_entries p_inv_refill_needs_level.
  // ---------------------------------------------------------------------------
  // End of the twins of the formal properties
  // ---------------------------------------------------------------------------

endmodule

bind iv_cmd_fifo iv_cmd_fifo_checker #(
    .FIFO_DEPTH(FIFO_DEPTH)
) u_iv_cmd_fifo_checker (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .fe_fifo_push_i           (fe_fifo_push_i),
    .fifo_fe_full_o           (fifo_fe_full_o),
    .fifo_fe_level_o          (fifo_fe_level_o),
    .fifo_fe_corrected_o      (fifo_fe_corrected_o),
    .fifo_sched_head_valid_o  (fifo_sched_head_valid_o),
    .fifo_sched_head_o        (fifo_sched_head_o),
    .fifo_sched_head_dirty_o  (fifo_sched_head_dirty_o),
    .fifo_sched_head_ecc_err_o(fifo_sched_head_ecc_err_o),
    .fifo_sched_head_fixed_o  (fifo_sched_head_fixed_o),
    .sched_fifo_pop_i         (sched_fifo_pop_i),
    .sched_fifo_flush_i       (sched_fifo_flush_i),
    .store_fe_busy_i          (store_fe_busy_i),
    .push_lo_data             (store_fifo_push_lo_i[DataW-1:0]),
    .push_hi_data             (store_fifo_push_hi_i[DataW-1:0]),
    .store_fifo_rsp_valid_i   (store_fifo_rsp_valid_i),
    .store_fifo_rsp_hi_i      (store_fifo_rsp_hi_i),
    .head_free                (head_free),
    .refill_state             (refill_q.state)
);
