// Bound checker of iv_cmd_fifo: no push while full or pop while empty, the
// level follows pushes minus pops, the head is the oldest pushed command, a
// corrected head is reported to the front end once, one cycle later, the
// one-hot head select follows the read pointer and the head register holds
// the head slot's entry.
module iv_cmd_fifo_checker
  import iv_pkg::*;
#(
    parameter  int unsigned FIFO_DEPTH = 4,
    localparam int unsigned LevelW     = 4
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          fe_fifo_push_i,
    input cmd_t                          fe_fifo_cmd_i,
    input logic                          fifo_fe_full_o,
    input logic [            LevelW-1:0] fifo_fe_level_o,
    input logic                          fifo_sched_head_valid_o,
    input cmd_t                          fifo_sched_head_o,
    input logic                          fifo_sched_head_ecc_err_o,
    input logic                          sched_fifo_pop_i,
    input logic                          sched_fifo_flush_i,
    input logic                          fifo_fe_corrected_o,
    // Head register: the head entry's codewords before correction
    input logic [             CodeW-1:0] head_lo_q,
    input logic [             CodeW-1:0] head_hi_q,
    // Payload array, which keeps the head's copy as pushed
    input logic [             CodeW-1:0] payload_lo_q             [FIFO_DEPTH],
    input logic [             CodeW-1:0] payload_hi_q             [FIFO_DEPTH],
    // Read pointer and its one-hot slot select
    input logic [$clog2(FIFO_DEPTH)-1:0] fifo_rd_ptr_q,
    input logic [        FIFO_DEPTH-1:0] fifo_rd_slot_q
);

  localparam int unsigned SlotW = $clog2(FIFO_DEPTH);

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

  // The head as it was pushed, encoded from the specification's column table:
  // a stored head that differs from it without being uncorrectable holds a
  // correctable error.
  function automatic logic [CheckW-1:0] check_bits(logic [DataW-1:0] data);
    logic [CheckW-1:0] check;
    check = '0;
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      if (data[bit_index]) begin
        check = check ^ HsiaoColumns[bit_index];
      end
    end
    return check;
  endfunction

  function automatic logic [CodeW-1:0] clean_codeword(logic [DataW-1:0] data);
    return {check_bits(data), data};
  endfunction

  logic [CodeW-1:0] clean_lo;
  logic [CodeW-1:0] clean_hi;
  logic             head_upset;
  logic             head_correctable;

  assign clean_lo = clean_codeword(model_head[DataW-1:0]);
  assign clean_hi = clean_codeword(model_head[2*DataW-1:DataW]);
  assign head_upset = (head_lo_q != clean_lo) || (head_hi_q != clean_hi);
  assign head_correctable = fifo_sched_head_valid_o && !fifo_sched_head_ecc_err_o && head_upset;

  // Hsiao correction of one stored word, from the specification's column
  // table: the data bits with a single-bit error undone (a flipped check bit
  // leaves the data as stored), and whether the word is uncorrectable.
  function automatic logic [DataW:0] corrected_data(logic [CodeW-1:0] codeword);
    logic [CheckW-1:0] syndrome;
    logic [ DataW-1:0] data;
    logic              located;
    syndrome = codeword[CodeW-1:DataW] ^ check_bits(codeword[DataW-1:0]);
    data = codeword[DataW-1:0];
    located = (syndrome == '0);
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      if (syndrome == HsiaoColumns[bit_index]) begin
        data[bit_index] = !data[bit_index];
        located = 1'b1;
      end
    end
    for (int unsigned check_index = 0; check_index < CheckW; check_index++) begin
      if (syndrome == CheckW'(1 << check_index)) begin
        located = 1'b1;
      end
    end
    return {!located, data};
  endfunction

  // The head slot's copy in the array, read through the binary read pointer
  // (not the FIFO's one-hot selects), and both copies corrected.
  logic [CodeW-1:0] slot_lo;
  logic [CodeW-1:0] slot_hi;
  logic [DataW:0] slot_lo_checked;
  logic [DataW:0] slot_hi_checked;
  logic [DataW:0] head_lo_checked;
  logic [DataW:0] head_hi_checked;
  logic copies_correctable;

  assign slot_lo = payload_lo_q[fifo_rd_ptr_q];
  assign slot_hi = payload_hi_q[fifo_rd_ptr_q];
  assign slot_lo_checked = corrected_data(slot_lo);
  assign slot_hi_checked = corrected_data(slot_hi);
  assign head_lo_checked = corrected_data(head_lo_q);
  assign head_hi_checked = corrected_data(head_hi_q);
  assign copies_correctable = !slot_lo_checked[DataW] && !slot_hi_checked[DataW] &&
      !head_lo_checked[DataW] && !head_hi_checked[DataW];

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (checks_off) !(fe_fifo_push_i && fifo_fe_full_o));

  a_no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !(sched_fifo_pop_i && !fifo_sched_head_valid_o));

  a_level_is_pushes_minus_pops :
  assert property (@(posedge clk_i) disable iff (checks_off)
      int'(fifo_fe_level_o) == model_level_q);

  a_level_bounded :
  assert property (@(posedge clk_i) disable iff (checks_off) int'(fifo_fe_level_o) <= FIFO_DEPTH);

  a_full_flag :
  assert property (@(posedge clk_i) disable iff (checks_off)
      fifo_fe_full_o == (int'(fifo_fe_level_o) == FIFO_DEPTH));

  // The one-hot head select and the binary read pointer name the same slot.
  a_rd_slot_is_rd_ptr :
  assert property (@(posedge clk_i) disable iff (checks_off)
      fifo_rd_slot_q == (FIFO_DEPTH'(1) << fifo_rd_ptr_q));

  a_head_valid_flag :
  assert property (@(posedge clk_i) disable iff (checks_off)
      fifo_sched_head_valid_o == (fifo_fe_level_o != '0));

  // The head register holds the entry of the head slot, which the array
  // keeps as pushed: both copies decode to the same command unless an upset
  // made either uncorrectable. Single-bit upsets in either copy (the array's
  // is never repaired) do not change the decoded command.
  a_head_reg_is_head_slot :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (fifo_sched_head_valid_o && copies_correctable) |->
      ((head_hi_checked[DataW-1:0] == slot_hi_checked[DataW-1:0]) &&
       (head_lo_checked[DataW-1:0] == slot_lo_checked[DataW-1:0])));

  // The corrected head equals the command pushed, unless the entry holds an
  // uncorrectable error, which the scheduler turns into CMD_ECC.
  a_head_in_order :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (fifo_sched_head_valid_o && !fifo_sched_head_ecc_err_o) |-> (fifo_sched_head_o == model_head));

  // A correctable head that stays (written back) or leaves by a pop is
  // reported in the next cycle; a flushed one is not.
  a_corrected_reported :
  assert property (@(posedge clk_i) disable iff (checks_off)
      head_correctable && !sched_fifo_flush_i |=> fifo_fe_corrected_o);

  a_corrected_only_for_correctable :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !(head_correctable && !sched_fifo_flush_i) |=> !fifo_fe_corrected_o);

  c_corrected_at_write_back :
  cover property (@(posedge clk_i) disable iff (checks_off)
      head_correctable && !sched_fifo_pop_i && !sched_fifo_flush_i ##1 fifo_fe_corrected_o);

  c_corrected_at_pop :
  cover property (@(posedge clk_i) disable iff (checks_off)
      head_correctable && sched_fifo_pop_i && !sched_fifo_flush_i ##1 fifo_fe_corrected_o);

  c_correctable_flushed :
  cover property (@(posedge clk_i) disable iff (checks_off) head_correctable && sched_fifo_flush_i);

  c_full :
  cover property (@(posedge clk_i) disable iff (checks_off) fifo_fe_full_o);

  c_push_and_pop :
  cover property (@(posedge clk_i) disable iff (checks_off)
      fe_fifo_push_i && sched_fifo_pop_i && fifo_sched_head_valid_o);

  c_pop_when_full :
  cover property (@(posedge clk_i) disable iff (checks_off) sched_fifo_pop_i && fifo_fe_full_o);

  c_flush_entries :
  cover property (@(posedge clk_i) disable iff (checks_off)
      sched_fifo_flush_i && fifo_sched_head_valid_o);

  c_flush_and_push :
  cover property (@(posedge clk_i) disable iff (checks_off) sched_fifo_flush_i && fe_fifo_push_i);

  c_head_ecc_err :
  cover property (@(posedge clk_i) disable iff (checks_off)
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
    .sched_fifo_flush_i       (sched_fifo_flush_i),
    .fifo_fe_corrected_o      (fifo_fe_corrected_o),
    .head_lo_q                (head_lo_q),
    .head_hi_q                (head_hi_q),
    .payload_lo_q             (payload_lo_q),
    .payload_hi_q             (payload_hi_q),
    .fifo_rd_ptr_q            (fifo_rd_ptr_q),
    .fifo_rd_slot_q           (fifo_rd_slot_q)
);
