// In-order write queue between the result producers (lane datapath, gather/
// scatter unit) and the pool port. Every step or write unit leaves one entry;
// entries with a write wait for their port grant, the others leave at once.
module iv_write_queue
  import iv_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Datapath push (cannot wait) and gather/scatter push (waits while the
    // datapath pushes)
    input  logic                  dp_wq_valid_i,
    input  wq_entry_t             dp_wq_entry_i,
    input  logic                  gs_wq_valid_i,
    input  wq_entry_t             gs_wq_entry_i,
    output logic                  wq_gs_ready_o,
    // Pool port
    output logic                  wq_arb_valid_o,
    output pool_req_t             wq_arb_req_o,
    input  logic                  arb_wq_grant_i,
    // Sequencer credit, scheduler events
    output logic                  wq_seq_credit_o,
    output logic                  wq_sched_retire_valid_o,
    output logic      [ChanW-1:0] wq_sched_retire_chan_o,
    output logic                  wq_sched_retire_aborted_o,
    output logic                  wq_sched_write_valid_o,
    output logic      [ChanW-1:0] wq_sched_write_chan_o,
    output logic      [StepW-1:0] wq_sched_write_inc_o,
    output logic                  wq_sched_flag_valid_o,
    output logic      [ChanW-1:0] wq_sched_flag_chan_o,
    output logic      [FlagW-1:0] wq_sched_flags_o,
    output logic                  tmr_mismatch_o
);

  // The head entry sits in its own register, so the port request comes
  // straight from flops; the other WqDepth - 1 entries wait in a ring behind it.
  localparam int unsigned BodyDepth = WqDepth - 1;
  localparam int unsigned PtrW = (BodyDepth > 1) ? $clog2(BodyDepth) : 1;
  localparam int unsigned LevelW = $clog2(WqDepth + 1);
  localparam logic [PtrW-1:0] LastSlot = PtrW'(BodyDepth - 1);

  // An entry's control fields decide retirement, credits and the write
  // address: they sit in TMR registers with the pointers and the count, as one
  // upset there could lose a retirement or an entry and hang a channel. The
  // codeword carries its own check bits and stays in plain flops.
  typedef struct packed {
    logic                write;
    logic                last;
    logic                aborted;
    logic [FlagW-1:0]    flags;
    logic [StepW-1:0]    wr_inc;
    logic [ChanW-1:0]    chan;
    logic [RegAddrW-1:0] addr;
  } wq_ctl_t;

  // One push a cycle: the datapath's entry comes out of its last stage and
  // cannot wait, so the gather/scatter unit holds its entry while the
  // datapath pushes. Both hold credits, so the queue has room for either.
  logic      push_valid;
  wq_entry_t push_entry;
  wq_ctl_t   push_ctl;

  assign wq_gs_ready_o = !dp_wq_valid_i;
  assign push_valid    = dp_wq_valid_i || gs_wq_valid_i;
  assign push_entry    = dp_wq_valid_i ? dp_wq_entry_i : gs_wq_entry_i;

  always_comb begin
    push_ctl.write   = push_entry.write;
    push_ctl.last    = push_entry.last;
    push_ctl.aborted = push_entry.aborted;
    push_ctl.flags   = push_entry.flags;
    push_ctl.wr_inc  = push_entry.wr_inc;
    push_ctl.chan    = push_entry.chan;
    push_ctl.addr    = push_entry.addr;
  end

  logic                 head_valid_q;
  wq_ctl_t              head_ctl_q;
  logic    [ CodeW-1:0] head_codeword_q;

  // Ring storage carries no reset of its codewords: every slot is qualified by
  // the count.
  wq_ctl_t              body_ctl_q      [BodyDepth];
  logic    [ CodeW-1:0] body_codeword_q [BodyDepth];
  logic    [  PtrW-1:0] body_rd_ptr_q;
  logic    [  PtrW-1:0] body_wr_ptr_q;
  logic    [LevelW-1:0] body_count_q;

  logic                 body_empty;
  logic                 head_leave;
  logic                 head_load;
  logic                 head_from_body;
  logic                 head_fill;
  logic                 body_push;
  logic                 body_pop;

  assign body_empty = (body_count_q == '0);

  // An entry without a write leaves at once; a write leaves with its grant.
  assign head_leave = head_valid_q && (!head_ctl_q.write || arb_wq_grant_i);
  assign head_load = !head_valid_q || head_leave;

  // The head refills from the ring, or straight from the push when the ring
  // is empty; a push that does not go to the head joins the ring.
  assign head_from_body = head_load && !body_empty;
  assign head_fill = head_from_body || (head_load && push_valid);
  assign body_pop = head_from_body;
  assign body_push = push_valid && !(head_load && body_empty);

  // The sequencer's credits keep a push away from a full queue; the bound
  // checker asserts it.

  // Mismatch flags of the TMR registers, ORed into tmr_mismatch_o for the
  // global counter.
  logic                    head_valid_mismatch;
  logic                    head_ctl_mismatch;
  logic    [BodyDepth-1:0] body_ctl_mismatch;
  logic                    wr_ptr_mismatch;
  logic                    rd_ptr_mismatch;
  logic                    count_mismatch;

  logic                    head_valid_d;
  wq_ctl_t                 head_ctl_d;

  assign head_valid_d = !body_empty || push_valid;

  iv_tmr_reg #(
      .WIDTH(1)
  ) u_head_valid (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (head_load),
      .d_i       (head_valid_d),
      .q_o       (head_valid_q),
      .mismatch_o(head_valid_mismatch)
  );

  assign head_ctl_d = head_from_body ? body_ctl_q[body_rd_ptr_q] : push_ctl;

  iv_tmr_reg #(
      .WIDTH($bits(wq_ctl_t))
  ) u_head_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (head_fill),
      .d_i       (head_ctl_d),
      .q_o       (head_ctl_q),
      .mismatch_o(head_ctl_mismatch)
  );

  always_ff @(posedge clk_i) begin
    if (head_from_body) begin
      head_codeword_q <= body_codeword_q[body_rd_ptr_q];
    end else if (head_fill) begin
      head_codeword_q <= push_entry.codeword;
    end
  end

  for (genvar slot = 0; slot < BodyDepth; slot++) begin : gen_body_slot
    logic slot_write;
    assign slot_write = body_push && (body_wr_ptr_q == PtrW'(slot));

    iv_tmr_reg #(
        .WIDTH($bits(wq_ctl_t))
    ) u_body_ctl (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .en_i      (slot_write),
        .d_i       (push_ctl),
        .q_o       (body_ctl_q[slot]),
        .mismatch_o(body_ctl_mismatch[slot])
    );

    always_ff @(posedge clk_i) begin
      if (slot_write) begin
        body_codeword_q[slot] <= push_entry.codeword;
      end
    end
  end

  logic [  PtrW-1:0] body_wr_ptr_d;
  logic [  PtrW-1:0] body_rd_ptr_d;
  logic              body_count_en;
  logic [LevelW-1:0] body_count_d;

  assign body_wr_ptr_d = (body_wr_ptr_q == LastSlot) ? '0 : body_wr_ptr_q + PtrW'(1);
  assign body_rd_ptr_d = (body_rd_ptr_q == LastSlot) ? '0 : body_rd_ptr_q + PtrW'(1);
  assign body_count_en = body_push ^ body_pop;
  assign body_count_d  = body_push ? body_count_q + LevelW'(1) : body_count_q - LevelW'(1);

  iv_tmr_reg #(
      .WIDTH(PtrW)
  ) u_body_wr_ptr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (body_push),
      .d_i       (body_wr_ptr_d),
      .q_o       (body_wr_ptr_q),
      .mismatch_o(wr_ptr_mismatch)
  );

  iv_tmr_reg #(
      .WIDTH(PtrW)
  ) u_body_rd_ptr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (body_pop),
      .d_i       (body_rd_ptr_d),
      .q_o       (body_rd_ptr_q),
      .mismatch_o(rd_ptr_mismatch)
  );

  iv_tmr_reg #(
      .WIDTH(LevelW)
  ) u_body_count (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (body_count_en),
      .d_i       (body_count_d),
      .q_o       (body_count_q),
      .mismatch_o(count_mismatch)
  );

  assign tmr_mismatch_o = head_valid_mismatch | head_ctl_mismatch | (|body_ctl_mismatch) |
      wr_ptr_mismatch | rd_ptr_mismatch | count_mismatch;

  // Port request: the head entry, when it carries a write.
  assign wq_arb_valid_o = head_valid_q && head_ctl_q.write;

  always_comb begin
    wq_arb_req_o          = '0;
    wq_arb_req_o.we       = 1'b1;
    wq_arb_req_o.addr     = head_ctl_q.addr;
    wq_arb_req_o.wdata    = head_codeword_q;
    wq_arb_req_o.tag.chan = head_ctl_q.chan;
  end

  // Events for the sequencer and the scheduler, all from the leaving entry.
  assign wq_seq_credit_o           = head_leave;
  assign wq_sched_retire_valid_o   = head_leave && head_ctl_q.last;
  assign wq_sched_retire_chan_o    = head_ctl_q.chan;
  assign wq_sched_retire_aborted_o = head_ctl_q.aborted;
  assign wq_sched_write_valid_o    = wq_arb_valid_o && arb_wq_grant_i;
  assign wq_sched_write_chan_o     = head_ctl_q.chan;
  assign wq_sched_write_inc_o      = head_ctl_q.wr_inc;
  assign wq_sched_flag_valid_o     = head_leave && (head_ctl_q.flags != '0);
  assign wq_sched_flag_chan_o      = head_ctl_q.chan;
  assign wq_sched_flags_o          = head_ctl_q.flags;

endmodule
