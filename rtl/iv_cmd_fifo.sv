// Per-channel command FIFO: FIFO_DEPTH 128-bit commands held as two Hsiao
// codewords each in plain flops, pointers and level in TMR registers. The
// head is decoded (corrected) combinationally for the scheduler and a
// corrected head is written back into its slot.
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

  assign tmr_mismatch_o = rd_ptr_mismatch || wr_ptr_mismatch || level_mismatch;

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

  // A corrected head is written back into its slot, so a second upset in the
  // same half cannot turn it into an uncorrectable entry while it waits (a
  // halted channel may hold its queue for a long time). A push never targets
  // the head slot of a non-empty FIFO, and a popped or flushed head needs no
  // repair.
  logic head_fix_we;
  logic [CodeW-1:0] head_lo_fixed;
  logic [CodeW-1:0] head_hi_fixed;
  logic head_lo_corrected;
  logic head_hi_corrected;

  assign head_fix_we = !fifo_empty && (head_lo_corrected || head_hi_corrected) && !pop_accept &&
      !sched_fifo_flush_i;

  for (genvar entry = 0; entry < FIFO_DEPTH; entry++) begin : gen_payload
    logic head_fix_entry;

    assign payload_we[entry] = push_accept && (fifo_wr_ptr_q == PtrW'(entry));
    assign head_fix_entry = head_fix_we && (fifo_rd_ptr_q == PtrW'(entry));

    always_ff @(posedge clk_i) begin
      if (payload_we[entry]) begin
        payload_lo_q[entry] <= push_lo_codeword;
        payload_hi_q[entry] <= push_hi_codeword;
      end else if (head_fix_entry) begin
        payload_lo_q[entry] <= head_lo_fixed;
        payload_hi_q[entry] <= head_hi_fixed;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head: read mux and correction
  // ---------------------------------------------------------------------------
  logic [CodeW-1:0] head_lo_codeword;
  logic [CodeW-1:0] head_hi_codeword;
  logic [HalfW-1:0] head_lo_data;
  logic [HalfW-1:0] head_hi_data;
  logic head_lo_uncorrectable;
  logic head_hi_uncorrectable;

  // The syndromes have no consumer here: the FIFO does not log its errors.
  logic [CheckW-1:0] head_lo_syndrome_unused;
  logic [CheckW-1:0] head_hi_syndrome_unused;

  assign head_lo_codeword = payload_lo_q[fifo_rd_ptr_q];
  assign head_hi_codeword = payload_hi_q[fifo_rd_ptr_q];

  iv_secded_dec u_head_lo_dec (
      .codeword_i     (head_lo_codeword),
      .data_o         (head_lo_data),
      .codeword_o     (head_lo_fixed),
      .syndrome_o     (head_lo_syndrome_unused),
      .corrected_o    (head_lo_corrected),
      .uncorrectable_o(head_lo_uncorrectable)
  );

  iv_secded_dec u_head_hi_dec (
      .codeword_i     (head_hi_codeword),
      .data_o         (head_hi_data),
      .codeword_o     (head_hi_fixed),
      .syndrome_o     (head_hi_syndrome_unused),
      .corrected_o    (head_hi_corrected),
      .uncorrectable_o(head_hi_uncorrectable)
  );

  assign fifo_sched_head_o = cmd_t'({head_hi_data, head_lo_data});
  assign fifo_sched_head_ecc_err_o = head_lo_uncorrectable || head_hi_uncorrectable;
  assign fifo_sched_head_valid_o = !fifo_empty;
  assign fifo_fe_level_o = fifo_level_q;
  assign fifo_fe_full_o = fifo_full;

endmodule
