// Bound checker of iv_cmd_fifo: no push while full or pop while empty, the
// level follows pushes minus pops, and the head is the oldest pushed command.
module iv_cmd_fifo_checker
  import iv_pkg::*;
#(
    parameter  int unsigned FIFO_DEPTH = 4,
    localparam int unsigned LevelW     = 4
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              fe_fifo_push_i,
    input cmd_t              fe_fifo_cmd_i,
    input logic              fifo_fe_full_o,
    input logic [LevelW-1:0] fifo_fe_level_o,
    input logic              fifo_sched_head_valid_o,
    input cmd_t              fifo_sched_head_o,
    input logic              fifo_sched_head_ecc_err_o,
    input logic              sched_fifo_pop_i,
    input logic              sched_fifo_flush_i
);

  localparam int unsigned SlotW = $clog2(FIFO_DEPTH);

  // Naming rst_ni directly in a property beside its asynchronous flops makes
  // the Verilator lint report it as both a synchronous and an asynchronous net.
  logic reset_active;

  assign reset_active = !rst_ni;

  // ---------------------------------------------------------------------------
  // Reference queue: counts accepted pushes and pops, keeps the commands
  // ---------------------------------------------------------------------------
  int unsigned model_level_q;
  int unsigned model_first_q;
  cmd_t model_entry_q[FIFO_DEPTH];
  logic model_push;
  logic model_pop;
  int unsigned model_next_level;
  int unsigned model_next_first;
  int unsigned model_push_slot;

  assign model_push = fe_fifo_push_i && (model_level_q < FIFO_DEPTH);
  assign model_pop  = sched_fifo_pop_i && (model_level_q != 0) && !sched_fifo_flush_i;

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
      model_entry_q[SlotW'(model_push_slot)] <= fe_fifo_cmd_i;
    end
  end

  cmd_t model_head;

  assign model_head = model_entry_q[SlotW'(model_first_q)];

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (reset_active) !(fe_fifo_push_i && fifo_fe_full_o));

  a_no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (reset_active)
      !(sched_fifo_pop_i && !fifo_sched_head_valid_o));

  a_level_is_pushes_minus_pops :
  assert property (@(posedge clk_i) disable iff (reset_active)
      int'(fifo_fe_level_o) == model_level_q);

  a_level_bounded :
  assert property (@(posedge clk_i) disable iff (reset_active) int'(fifo_fe_level_o) <= FIFO_DEPTH);

  a_full_flag :
  assert property (@(posedge clk_i) disable iff (reset_active)
      fifo_fe_full_o == (int'(fifo_fe_level_o) == FIFO_DEPTH));

  a_head_valid_flag :
  assert property (@(posedge clk_i) disable iff (reset_active)
      fifo_sched_head_valid_o == (fifo_fe_level_o != '0));

  // The corrected head equals the command pushed, unless the entry holds an
  // uncorrectable error, which the scheduler turns into CMD_ECC.
  a_head_in_order :
  assert property (@(posedge clk_i) disable iff (reset_active)
      (fifo_sched_head_valid_o && !fifo_sched_head_ecc_err_o) |-> (fifo_sched_head_o == model_head));

  c_full :
  cover property (@(posedge clk_i) disable iff (reset_active) fifo_fe_full_o);

  c_push_and_pop :
  cover property (@(posedge clk_i) disable iff (reset_active)
      fe_fifo_push_i && sched_fifo_pop_i && fifo_sched_head_valid_o);

  c_pop_when_full :
  cover property (@(posedge clk_i) disable iff (reset_active) sched_fifo_pop_i && fifo_fe_full_o);

  c_flush_entries :
  cover property (@(posedge clk_i) disable iff (reset_active)
      sched_fifo_flush_i && fifo_sched_head_valid_o);

  c_flush_and_push :
  cover property (@(posedge clk_i) disable iff (reset_active) sched_fifo_flush_i && fe_fifo_push_i);

  c_head_ecc_err :
  cover property (@(posedge clk_i) disable iff (reset_active)
      fifo_sched_head_valid_o && fifo_sched_head_ecc_err_o);

endmodule

bind iv_cmd_fifo iv_cmd_fifo_checker #(
    .FIFO_DEPTH(FIFO_DEPTH)
) u_iv_cmd_fifo_checker (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .fe_fifo_push_i           (fe_fifo_push_i),
    .fe_fifo_cmd_i            (fe_fifo_cmd_i),
    .fifo_fe_full_o           (fifo_fe_full_o),
    .fifo_fe_level_o          (fifo_fe_level_o),
    .fifo_sched_head_valid_o  (fifo_sched_head_valid_o),
    .fifo_sched_head_o        (fifo_sched_head_o),
    .fifo_sched_head_ecc_err_o(fifo_sched_head_ecc_err_o),
    .sched_fifo_pop_i         (sched_fifo_pop_i),
    .sched_fifo_flush_i       (sched_fifo_flush_i)
);
