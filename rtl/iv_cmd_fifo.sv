// Per-channel command FIFO: the head entry in a head register of two Hsiao
// codewords, the entries behind it in the shared command store. Level, ring
// pointers and the refill state in TMR registers. The head goes out raw
// with a dirty flag for the start decision, and corrected for the rest.
module iv_cmd_fifo
  import iv_pkg::*;
#(
    parameter  int unsigned FIFO_DEPTH = 4,
    // FIFO_FE level width: counts 0 to 8 entries
    localparam int unsigned LevelW     = 4,
    localparam int unsigned SlotW      = $clog2(FIFO_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // Front end
    input  logic              fe_fifo_push_i,
    output logic              fifo_fe_full_o,
    output logic [LevelW-1:0] fifo_fe_level_o,
    output logic              fifo_fe_corrected_o,

    // Scheduler and group checker
    output logic fifo_sched_head_valid_o,
    output cmd_t fifo_sched_head_o,
    output logic fifo_sched_head_dirty_o,
    output logic fifo_sched_head_ecc_err_o,
    output cmd_t fifo_sched_head_fixed_o,
    input  logic sched_fifo_pop_i,
    input  logic sched_fifo_flush_i,

    // Command store
    input  logic [CodeW-1:0] store_fifo_push_lo_i,
    input  logic [CodeW-1:0] store_fifo_push_hi_i,
    input  logic             store_fe_busy_i,
    output logic             fifo_store_push_o,
    output logic [SlotW-1:0] fifo_store_wr_slot_o,
    output logic             fifo_store_rd_req_o,
    output logic             fifo_store_rd_hi_o,
    output logic [SlotW-1:0] fifo_store_rd_slot_o,
    input  logic             store_fifo_rd_grant_i,
    input  logic             store_fifo_rsp_valid_i,
    input  logic             store_fifo_rsp_hi_i,
    input  logic [CodeW-1:0] store_fifo_rsp_codeword_i,
    input  logic             store_fifo_rsp_corrected_i,
    input  logic             store_fifo_rsp_uncorrectable_i,

    output logic tmr_mismatch_o
);

  localparam logic [LevelW-1:0] LevelFull = LevelW'(FIFO_DEPTH);
  localparam logic [LevelW-1:0] LevelOne = LevelW'(1);
  localparam logic [SlotW-1:0] SlotOne = SlotW'(1);

  if ((FIFO_DEPTH != 2) && (FIFO_DEPTH != 4) && (FIFO_DEPTH != 8)) begin : gen_bad_depth
    $error("iv_cmd_fifo: FIFO_DEPTH must be 2, 4 or 8");
  end

  // ---------------------------------------------------------------------------
  // Refill state (TMR): the head register's two halves reloaded from the store
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    REFILL_IDLE = 2'd0,  // the head register holds the head (or the FIFO is empty)
    REFILL_LO   = 2'd1,  // low half read requested
    REFILL_HI   = 2'd2,  // low half read granted, high half requested
    REFILL_WAIT = 2'd3   // both reads granted, waiting for the high half
  } refill_state_e;

  typedef struct packed {
    refill_state_e state;
    logic          lo_corrected;      // the low half was corrected on its way in
    logic          lo_uncorrectable;  // the low half arrived uncorrectable
  } refill_t;

  refill_t              refill_q;
  refill_t              refill_d;
  logic                 refill_mismatch;

  // ---------------------------------------------------------------------------
  // Level and ring pointers (TMR); an entry's ring position is its store slot
  // ---------------------------------------------------------------------------
  logic    [LevelW-1:0] fifo_level_q;
  logic    [LevelW-1:0] fifo_level_d;
  logic                 fifo_level_en;
  logic                 level_mismatch;
  logic    [ SlotW-1:0] fifo_wr_ptr_q;
  logic    [ SlotW-1:0] fifo_wr_ptr_d;
  logic                 fifo_wr_ptr_en;
  logic                 wr_ptr_mismatch;
  logic    [ SlotW-1:0] fifo_rd_ptr_q;
  logic    [ SlotW-1:0] fifo_rd_ptr_d;
  logic                 fifo_rd_ptr_en;
  logic                 rd_ptr_mismatch;

  logic                 fifo_full;
  logic                 fifo_empty;
  logic                 head_valid;
  logic                 head_free;
  logic                 push_accept;
  logic                 push_to_store;
  logic                 pop_accept;
  logic                 refill_start;
  logic                 rsp_lo_take;
  logic                 rsp_hi_take;

  assign fifo_full = (fifo_level_q == LevelFull);
  assign fifo_empty = (fifo_level_q == '0);
  assign head_valid = !fifo_empty && (refill_q.state == REFILL_IDLE);

  // A push to a full FIFO and a pop without a valid head are ignored; the
  // front end answers the push with ERR_O. A flush wins over a pop, but a
  // push in the flush cycle is kept: it was issued after the flush request.
  assign pop_accept = sched_fifo_pop_i && head_valid && !sched_fifo_flush_i;

  // The head register takes a push when nothing is queued ahead of it: an
  // empty FIFO, a pop of the only entry, or a flush. Any other push goes to
  // the store through the push buffer, which has no room while it still
  // holds both halves of the last one (the front end holds the bus then;
  // a push it lets through is ignored).
  assign head_free = sched_fifo_flush_i || fifo_empty || ((fifo_level_q == LevelOne) && pop_accept);
  assign push_accept = fe_fifo_push_i && !fifo_full && (head_free || !store_fe_busy_i);
  assign push_to_store = push_accept && !head_free;

  // A pop with entries behind the head starts the refill.
  assign refill_start = pop_accept && (fifo_level_q > LevelOne);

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

  // Every entry keeps the store slot of its ring position, so the entry being
  // refilled keeps its slot until both halves are read, while a push into
  // the last free position writes another. The head's own slot is unused
  // while the head register holds it. A flush drops every entry by moving
  // the read pointer to the write pointer; a push in the flush cycle takes
  // that position.
  assign fifo_wr_ptr_en = push_accept;
  assign fifo_wr_ptr_d  = fifo_wr_ptr_q + SlotOne;

  iv_tmr_reg #(
      .WIDTH(SlotW),
      .RESET_VALUE('0)
  ) u_wr_ptr_tmr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (fifo_wr_ptr_en),
      .d_i       (fifo_wr_ptr_d),
      .q_o       (fifo_wr_ptr_q),
      .mismatch_o(wr_ptr_mismatch)
  );

  assign fifo_rd_ptr_en = pop_accept || sched_fifo_flush_i;
  assign fifo_rd_ptr_d  = sched_fifo_flush_i ? fifo_wr_ptr_q : (fifo_rd_ptr_q + SlotOne);

  iv_tmr_reg #(
      .WIDTH(SlotW),
      .RESET_VALUE('0)
  ) u_rd_ptr_tmr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (fifo_rd_ptr_en),
      .d_i       (fifo_rd_ptr_d),
      .q_o       (fifo_rd_ptr_q),
      .mismatch_o(rd_ptr_mismatch)
  );

  assign fifo_store_push_o = push_to_store;
  assign fifo_store_wr_slot_o = fifo_wr_ptr_q;
  assign fifo_store_rd_req_o = (refill_q.state == REFILL_LO) || (refill_q.state == REFILL_HI);
  assign fifo_store_rd_hi_o = (refill_q.state == REFILL_HI);
  assign fifo_store_rd_slot_o = fifo_rd_ptr_q;

  // ---------------------------------------------------------------------------
  // Refill state machine
  // ---------------------------------------------------------------------------
  // Responses come two cycles after their grants and in grant order. One
  // is taken only in a state that waits for it: a response of a refill cut
  // short by a flush arrives within two cycles of the flush, before a new
  // refill can have been granted (that needs two pushes and a pop first).
  assign rsp_lo_take = store_fifo_rsp_valid_i && !store_fifo_rsp_hi_i && !sched_fifo_flush_i &&
      ((refill_q.state == REFILL_HI) || (refill_q.state == REFILL_WAIT));
  assign rsp_hi_take = store_fifo_rsp_valid_i && store_fifo_rsp_hi_i && !sched_fifo_flush_i &&
      (refill_q.state == REFILL_WAIT);

  always_comb begin
    refill_d = refill_q;
    if (sched_fifo_flush_i) begin
      refill_d = '{state: REFILL_IDLE, lo_corrected: 1'b0, lo_uncorrectable: 1'b0};
    end else begin
      unique case (refill_q.state)
        REFILL_IDLE: begin
          if (refill_start) begin
            refill_d = '{state: REFILL_LO, lo_corrected: 1'b0, lo_uncorrectable: 1'b0};
          end
        end
        REFILL_LO: begin
          if (store_fifo_rd_grant_i) begin
            refill_d.state = REFILL_HI;
          end
        end
        REFILL_HI: begin
          if (store_fifo_rd_grant_i) begin
            refill_d.state = REFILL_WAIT;
          end
        end
        default: begin
          if (rsp_hi_take) begin
            refill_d.state = REFILL_IDLE;
          end
        end
      endcase
      if (rsp_lo_take) begin
        refill_d.lo_corrected = store_fifo_rsp_corrected_i;
        refill_d.lo_uncorrectable = store_fifo_rsp_uncorrectable_i;
      end
    end
  end

  iv_tmr_reg #(
      .WIDTH($bits(refill_t)),
      .RESET_VALUE('0)
  ) u_refill_tmr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (refill_d),
      .q_o       (refill_q),
      .mismatch_o(refill_mismatch)
  );

  assign tmr_mismatch_o = level_mismatch || wr_ptr_mismatch || rd_ptr_mismatch || refill_mismatch;

  // ---------------------------------------------------------------------------
  // Head register: the head entry's codewords, no reset (qualified by the
  // level and the refill state)
  // ---------------------------------------------------------------------------
  logic [ CodeW-1:0] head_lo_q;
  logic [ CodeW-1:0] head_hi_q;
  logic [ CodeW-1:0] head_lo_d;
  logic [ CodeW-1:0] head_hi_d;
  logic              head_lo_en;
  logic              head_hi_en;
  logic [ CodeW-1:0] head_lo_fixed;
  logic [ CodeW-1:0] head_hi_fixed;
  logic [ DataW-1:0] head_lo_data;
  logic [ DataW-1:0] head_hi_data;
  logic [CheckW-1:0] head_lo_syndrome;
  logic [CheckW-1:0] head_hi_syndrome;
  logic              head_lo_corrected;
  logic              head_hi_corrected;
  logic              head_lo_uncorrectable;
  logic              head_hi_uncorrectable;
  logic              head_take_push;
  logic              head_fix_we;

  // The push goes in whenever the register has no head to keep (empty, the
  // only entry popped, a flush); without a push it takes an unused word.
  // Refill responses come corrected from the store. A valid head with a
  // correctable half is written back corrected, so a second upset in the
  // same half cannot turn it uncorrectable while it waits (a halted channel
  // may hold its queue for a long time); an uncorrectable or clean half is
  // rewritten unchanged. A pop with entries behind keeps the old word until
  // the refill.
  assign head_take_push = head_free;
  assign head_fix_we = head_valid && (head_lo_corrected || head_hi_corrected);

  always_comb begin
    if (head_take_push) begin
      head_lo_d = store_fifo_push_lo_i;
      head_hi_d = store_fifo_push_hi_i;
    end else if (rsp_lo_take || rsp_hi_take) begin
      head_lo_d = store_fifo_rsp_codeword_i;
      head_hi_d = store_fifo_rsp_codeword_i;
    end else begin
      head_lo_d = head_lo_fixed;
      head_hi_d = head_hi_fixed;
    end
  end

  assign head_lo_en = head_take_push || rsp_lo_take || (head_fix_we && !pop_accept);
  assign head_hi_en = head_take_push || rsp_hi_take || (head_fix_we && !pop_accept);

  always_ff @(posedge clk_i) begin
    if (head_lo_en) begin
      head_lo_q <= head_lo_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_hi_en) begin
      head_hi_q <= head_hi_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Head: raw bits and dirty flag for the start decision, corrected copy
  // ---------------------------------------------------------------------------
  iv_secded_dec u_head_lo_dec (
      .codeword_i     (head_lo_q),
      .data_o         (head_lo_data),
      .codeword_o     (head_lo_fixed),
      .syndrome_o     (head_lo_syndrome),
      .corrected_o    (head_lo_corrected),
      .uncorrectable_o(head_lo_uncorrectable)
  );

  iv_secded_dec u_head_hi_dec (
      .codeword_i     (head_hi_q),
      .data_o         (head_hi_data),
      .codeword_o     (head_hi_fixed),
      .syndrome_o     (head_hi_syndrome),
      .corrected_o    (head_hi_corrected),
      .uncorrectable_o(head_hi_uncorrectable)
  );

  // The decision path sees the register's data bits and the syndromes only;
  // the correction feeds the write-back and the corrected copy.
  assign fifo_sched_head_o = cmd_t'({head_hi_q[DataW-1:0], head_lo_q[DataW-1:0]});
  assign fifo_sched_head_dirty_o = (head_lo_syndrome != '0) || (head_hi_syndrome != '0);
  assign fifo_sched_head_fixed_o = cmd_t'({head_hi_data, head_lo_data});
  assign fifo_sched_head_ecc_err_o = head_lo_uncorrectable || head_hi_uncorrectable;
  assign fifo_sched_head_valid_o = head_valid;
  assign fifo_fe_level_o = fifo_level_q;
  assign fifo_fe_full_o = fifo_full;

  // ---------------------------------------------------------------------------
  // Correction reports
  // ---------------------------------------------------------------------------
  // One report per corrected entry: when a refill brings it in with either
  // half corrected, and at each write-back of an upset in the head register
  // (or at its pop when it leaves first). An entry with an uncorrectable
  // half is not corrected (the scheduler rejects it), and a flushed one is
  // dropped unused. The two cases never meet: the head is not valid during
  // a refill. Registered, so the front end's counter sees a flop.
  logic refill_corrected;
  logic head_corrected;
  logic corrected_d;
  logic corrected_q;
  logic corrected_en;

  assign refill_corrected = rsp_hi_take && (refill_q.lo_corrected || store_fifo_rsp_corrected_i) &&
      !refill_q.lo_uncorrectable && !store_fifo_rsp_uncorrectable_i;
  assign head_corrected = head_valid && (head_lo_corrected || head_hi_corrected) &&
      !head_lo_uncorrectable && !head_hi_uncorrectable && !sched_fifo_flush_i;
  assign corrected_d = refill_corrected || head_corrected;
  assign corrected_en = corrected_d || corrected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_q <= 1'b0;
    end else if (corrected_en) begin
      corrected_q <= corrected_d;
    end
  end

  assign fifo_fe_corrected_o = corrected_q;

endmodule
