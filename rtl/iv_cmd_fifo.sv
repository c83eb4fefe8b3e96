// Per-channel command FIFO: FIFO_DEPTH 128-bit commands held as two Hsiao
// codewords each in plain flops, pointers and level in TMR registers, and the
// head entry's codewords in a head register, decoded (corrected)
// combinationally for the scheduler; a corrected head is written back into
// the head register and reported once to the front end.
module iv_cmd_fifo
  import iv_pkg::*;
#(
    parameter  int unsigned FIFO_DEPTH = 4,
    // FIFO_FE level width: counts 0 to 8 entries
    localparam int unsigned LevelW     = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic fe_fifo_push_i,
    input cmd_t fe_fifo_cmd_i,
    output logic fifo_fe_full_o,
    output logic [LevelW-1:0] fifo_fe_level_o,
    output logic fifo_sched_head_valid_o,
    output cmd_t fifo_sched_head_o,
    output logic fifo_sched_head_ecc_err_o,
    input logic sched_fifo_pop_i,
    input logic sched_fifo_flush_i,
    output logic fifo_fe_corrected_o,
    output logic tmr_mismatch_o
);

  localparam int unsigned PtrW = (FIFO_DEPTH > 1) ? $clog2(FIFO_DEPTH) : 1;
  localparam int unsigned HalfW = DataW;
  localparam logic [LevelW-1:0] LevelFull = LevelW'(FIFO_DEPTH);
  localparam logic [LevelW-1:0] LevelOne = LevelW'(1);
  localparam logic [PtrW-1:0] PtrOne = PtrW'(1);

  if ((FIFO_DEPTH != 2) && (FIFO_DEPTH != 4) && (FIFO_DEPTH != 8)) begin : gen_bad_depth
    $error("iv_cmd_fifo: FIFO_DEPTH must be 2, 4 or 8");
  end

  // ---------------------------------------------------------------------------
  // Pointers and level (TMR)
  // ---------------------------------------------------------------------------
  logic [PtrW-1:0] fifo_rd_ptr_q;
  logic [PtrW-1:0] fifo_wr_ptr_q;
  logic [LevelW-1:0] fifo_level_q;
  logic [PtrW-1:0] fifo_rd_ptr_d;
  logic [PtrW-1:0] fifo_wr_ptr_d;
  logic [LevelW-1:0] fifo_level_d;
  logic fifo_rd_ptr_en;
  logic fifo_wr_ptr_en;
  logic fifo_level_en;
  logic rd_ptr_mismatch;
  logic wr_ptr_mismatch;
  logic level_mismatch;
  // One-hot copy of the read pointer: selects the head slot with one AND-OR
  // level instead of a binary mux tree behind the pointer's vote and decode,
  // on the path from the FIFO through the corrector and the start pick into
  // the group checker's decode register.
  logic [FIFO_DEPTH-1:0] fifo_rd_slot_q;
  logic [FIFO_DEPTH-1:0] fifo_rd_slot_d;
  logic [FIFO_DEPTH-1:0] fifo_wr_slot;
  logic rd_slot_mismatch;

  logic fifo_full;
  logic fifo_empty;
  logic push_accept;
  logic pop_accept;

  assign fifo_full = (fifo_level_q == LevelFull);
  assign fifo_empty = (fifo_level_q == '0);

  // A push to a full FIFO and a pop of an empty one are ignored; the front
  // end answers the push with ERR_O. A flush wins over a pop, but a push in
  // the flush cycle is kept: it was issued after the flush request.
  assign push_accept = fe_fifo_push_i && !fifo_full;
  assign pop_accept = sched_fifo_pop_i && !fifo_empty && !sched_fifo_flush_i;

  assign fifo_wr_ptr_en = push_accept;
  assign fifo_wr_ptr_d = fifo_wr_ptr_q + PtrOne;

  // Flush drops every entry by moving the read pointer to the write pointer.
  assign fifo_rd_ptr_en = pop_accept || sched_fifo_flush_i;
  assign fifo_rd_ptr_d = sched_fifo_flush_i ? fifo_wr_ptr_q : (fifo_rd_ptr_q + PtrOne);

  // Slot decodes from the pointer flops: a push's write enable is one AND of
  // the push, not full and the slot, and the encoders feed only the data
  // inputs, so the bus decode of a push waits on no pointer logic or encode.
  always_comb begin
    for (int unsigned entry = 0; entry < FIFO_DEPTH; entry++) begin
      fifo_wr_slot[entry] = (fifo_wr_ptr_q == PtrW'(entry));
    end
  end

  // The slot select moves with the read pointer: rotated by a pop, the
  // write pointer's slot after a flush.
  assign fifo_rd_slot_d = sched_fifo_flush_i ? fifo_wr_slot :
      {fifo_rd_slot_q[FIFO_DEPTH-2:0], fifo_rd_slot_q[FIFO_DEPTH-1]};

  assign fifo_level_en = push_accept || pop_accept || sched_fifo_flush_i;

  always_comb begin
    if (sched_fifo_flush_i) begin
      fifo_level_d = push_accept ? LevelOne : '0;
    end else if (push_accept && !pop_accept) begin
      fifo_level_d = fifo_level_q + LevelOne;
    end else if (pop_accept && !push_accept) begin
      fifo_level_d = fifo_level_q - LevelOne;
    end else begin
      fifo_level_d = fifo_level_q;
    end
  end

  iv_tmr_reg #(
      .WIDTH(PtrW),
      .RESET_VALUE('0)
  ) u_rd_ptr_tmr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (fifo_rd_ptr_en),
      .d_i       (fifo_rd_ptr_d),
      .q_o       (fifo_rd_ptr_q),
      .mismatch_o(rd_ptr_mismatch)
  );

  iv_tmr_reg #(
      .WIDTH(FIFO_DEPTH),
      .RESET_VALUE(FIFO_DEPTH'(1))
  ) u_rd_slot_tmr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (fifo_rd_ptr_en),
      .d_i       (fifo_rd_slot_d),
      .q_o       (fifo_rd_slot_q),
      .mismatch_o(rd_slot_mismatch)
  );

  iv_tmr_reg #(
      .WIDTH(PtrW),
      .RESET_VALUE('0)
  ) u_wr_ptr_tmr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (fifo_wr_ptr_en),
      .d_i       (fifo_wr_ptr_d),
      .q_o       (fifo_wr_ptr_q),
      .mismatch_o(wr_ptr_mismatch)
  );

  iv_tmr_reg #(
      .WIDTH(LevelW),
      .RESET_VALUE('0)
  ) u_level_tmr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (fifo_level_en),
      .d_i       (fifo_level_d),
      .q_o       (fifo_level_q),
      .mismatch_o(level_mismatch)
  );

  assign tmr_mismatch_o = rd_ptr_mismatch || rd_slot_mismatch || wr_ptr_mismatch || level_mismatch;

  // ---------------------------------------------------------------------------
  // Payload: SECDED codewords, no reset (qualified by the level)
  // ---------------------------------------------------------------------------
  logic [CodeW-1:0] push_lo_codeword;
  logic [CodeW-1:0] push_hi_codeword;
  logic [CodeW-1:0] payload_lo_q[FIFO_DEPTH];
  logic [CodeW-1:0] payload_hi_q[FIFO_DEPTH];
  logic [FIFO_DEPTH-1:0] payload_we;

  iv_secded_enc u_push_lo_enc (
      .data_i    (fe_fifo_cmd_i[HalfW-1:0]),
      .codeword_o(push_lo_codeword)
  );

  iv_secded_enc u_push_hi_enc (
      .data_i    (fe_fifo_cmd_i[2*HalfW-1:HalfW]),
      .codeword_o(push_hi_codeword)
  );

  // Every push is stored at the write pointer, also one that becomes the
  // head at once; the head's slot is not read again while the head register
  // holds it, so the array is written by pushes only.
  for (genvar entry = 0; entry < FIFO_DEPTH; entry++) begin : gen_payload
    assign payload_we[entry] = fe_fifo_push_i && !fifo_full && fifo_wr_slot[entry];

    always_ff @(posedge clk_i) begin
      if (payload_we[entry]) begin
        payload_lo_q[entry] <= push_lo_codeword;
        payload_hi_q[entry] <= push_hi_codeword;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head register: the head entry's codewords, no reset (qualified by the level)
  // ---------------------------------------------------------------------------
  // The head corrector decodes this register directly, so no pointer select
  // sits between a flop and the corrector on the path through the start pick
  // into the group checker's decode register.
  logic [CodeW-1:0] head_lo_q;
  logic [CodeW-1:0] head_hi_q;
  logic [CodeW-1:0] head_lo_d;
  logic [CodeW-1:0] head_hi_d;
  logic head_en;
  logic [CodeW-1:0] head_lo_fixed;
  logic [CodeW-1:0] head_hi_fixed;
  logic head_lo_corrected;
  logic head_hi_corrected;
  logic head_fix_we;
  logic [FIFO_DEPTH-1:0] next_slot;
  logic [CodeW-1:0] next_lo_codeword;
  logic [CodeW-1:0] next_hi_codeword;
  logic head_take_push;
  logic [CodeW-1:0] pop_lo_codeword;
  logic [CodeW-1:0] pop_hi_codeword;
  logic [CodeW-1:0] stay_lo_codeword;
  logic [CodeW-1:0] stay_hi_codeword;

  // The entry behind the head sits in the slot after the read slot: the
  // rotated one-hot select is wiring from the slot flops.
  assign next_slot = {fifo_rd_slot_q[FIFO_DEPTH-2:0], fifo_rd_slot_q[FIFO_DEPTH-1]};

  always_comb begin
    next_lo_codeword = '0;
    next_hi_codeword = '0;
    for (int unsigned entry = 0; entry < FIFO_DEPTH; entry++) begin
      next_lo_codeword = next_lo_codeword | ({CodeW{next_slot[entry]}} & payload_lo_q[entry]);
      next_hi_codeword = next_hi_codeword | ({CodeW{next_slot[entry]}} & payload_hi_q[entry]);
    end
  end

  // Every choice but the late pop and flush is made from flops and the push
  // beforehand, so those two pass one mux level each into the register's 144
  // data inputs. A pop of the only entry takes the push (if any: otherwise
  // the FIFO is empty and the register unused); a pop with an entry behind
  // takes that entry. Without a pop, an empty FIFO takes the push and a
  // non-empty one its corrected head: a corrected head is written back, so a
  // second upset in the same half cannot turn it into an uncorrectable entry
  // while it waits (a halted channel may hold its queue for a long time); an
  // uncorrectable or clean head is rewritten unchanged. A flush takes the
  // push, which stays as the only entry. An ignored pop of an empty FIFO
  // takes the push like an empty FIFO without one.
  assign head_take_push   = (fifo_level_q <= LevelOne);
  assign pop_lo_codeword  = head_take_push ? push_lo_codeword : next_lo_codeword;
  assign pop_hi_codeword  = head_take_push ? push_hi_codeword : next_hi_codeword;
  assign stay_lo_codeword = fifo_empty ? push_lo_codeword : head_lo_fixed;
  assign stay_hi_codeword = fifo_empty ? push_hi_codeword : head_hi_fixed;

  always_comb begin
    if (sched_fifo_flush_i) begin
      head_lo_d = push_lo_codeword;
      head_hi_d = push_hi_codeword;
    end else if (sched_fifo_pop_i) begin
      head_lo_d = pop_lo_codeword;
      head_hi_d = pop_hi_codeword;
    end else begin
      head_lo_d = stay_lo_codeword;
      head_hi_d = stay_hi_codeword;
    end
  end

  // Loaded while empty (the push, if any, becomes the head; without one the
  // register stays unused), by a pop or flush, and by a correction. The
  // push decode does not reach the enable, only the encoders' data, as for
  // the array.
  assign head_fix_we = !fifo_empty && (head_lo_corrected || head_hi_corrected);
  assign head_en = fifo_empty || sched_fifo_pop_i || sched_fifo_flush_i || head_fix_we;

  always_ff @(posedge clk_i) begin
    if (head_en) begin
      head_lo_q <= head_lo_d;
      head_hi_q <= head_hi_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Head: correction
  // ---------------------------------------------------------------------------
  logic [HalfW-1:0] head_lo_data;
  logic [HalfW-1:0] head_hi_data;
  logic head_lo_uncorrectable;
  logic head_hi_uncorrectable;

  // The syndromes have no consumer here: the FIFO does not log its errors.
  logic [CheckW-1:0] head_lo_syndrome_unused;
  logic [CheckW-1:0] head_hi_syndrome_unused;

  iv_secded_dec u_head_lo_dec (
      .codeword_i     (head_lo_q),
      .data_o         (head_lo_data),
      .codeword_o     (head_lo_fixed),
      .syndrome_o     (head_lo_syndrome_unused),
      .corrected_o    (head_lo_corrected),
      .uncorrectable_o(head_lo_uncorrectable)
  );

  iv_secded_dec u_head_hi_dec (
      .codeword_i     (head_hi_q),
      .data_o         (head_hi_data),
      .codeword_o     (head_hi_fixed),
      .syndrome_o     (head_hi_syndrome_unused),
      .corrected_o    (head_hi_corrected),
      .uncorrectable_o(head_hi_uncorrectable)
  );

  // One report per corrected entry: at its write-back, or at its pop when it
  // leaves first; the head register is clean afterwards. An entry with an
  // uncorrectable half is not corrected (the scheduler rejects it), and a
  // flushed one is dropped unused. Registered, so the front end's counter
  // sees a flop and not the head decoder.
  logic head_corrected_d;
  logic head_corrected_q;
  logic head_corrected_en;

  assign head_corrected_d = !fifo_empty && (head_lo_corrected || head_hi_corrected) &&
      !head_lo_uncorrectable && !head_hi_uncorrectable && !sched_fifo_flush_i;
  assign head_corrected_en = head_corrected_d || head_corrected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_corrected_q <= 1'b0;
    end else if (head_corrected_en) begin
      head_corrected_q <= head_corrected_d;
    end
  end

  assign fifo_fe_corrected_o = head_corrected_q;

  assign fifo_sched_head_o = cmd_t'({head_hi_data, head_lo_data});
  assign fifo_sched_head_ecc_err_o = head_lo_uncorrectable || head_hi_uncorrectable;
  assign fifo_sched_head_valid_o = !fifo_empty;
  assign fifo_fe_level_o = fifo_level_q;
  assign fifo_fe_full_o = fifo_full;

endmodule
