// In-order write queue between the lane datapath and the pool port. Every step
// leaves one entry; entries with a write wait for their port grant, the others
// (dot partial steps, dropped steps) leave without a port access.
module iv_write_queue
  import iv_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Datapath push
    input  logic                  dp_wq_valid_i,
    input  wq_entry_t             dp_wq_entry_i,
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
    output logic      [ChanW-1:0] wq_sched_write_chan_o
);

  // The head entry sits in its own register, so the port request comes
  // straight from flops; the other WqDepth - 1 entries wait in a ring behind it.
  localparam int unsigned BodyDepth = WqDepth - 1;
  localparam int unsigned PtrW = (BodyDepth > 1) ? $clog2(BodyDepth) : 1;
  localparam int unsigned LevelW = $clog2(WqDepth + 1);
  localparam logic [PtrW-1:0] LastSlot = PtrW'(BodyDepth - 1);

  logic                   head_valid_q;
  wq_entry_t              head_q;

  // Ring storage carries no reset: every slot is qualified by the count.
  wq_entry_t              body_slot_q    [BodyDepth];
  logic      [  PtrW-1:0] body_rd_ptr_q;
  logic      [  PtrW-1:0] body_wr_ptr_q;
  logic      [LevelW-1:0] body_count_q;

  logic                   body_empty;
  logic                   head_leave;
  logic                   head_load;
  logic                   head_from_body;
  logic                   body_push;
  logic                   body_pop;

  assign body_empty = (body_count_q == '0);

  // An entry without a write leaves at once; a write leaves with its grant.
  assign head_leave = head_valid_q && (!head_q.write || arb_wq_grant_i);
  assign head_load = !head_valid_q || head_leave;

  // The head refills from the ring, or straight from the push when the ring
  // is empty; a push that does not go to the head joins the ring.
  assign head_from_body = head_load && !body_empty;
  assign body_pop = head_from_body;
  assign body_push = dp_wq_valid_i && !(head_load && body_empty);

  // The sequencer's credits keep a push away from a full queue; the bound
  // checker asserts it.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (head_load) begin
      head_valid_q <= !body_empty || dp_wq_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_from_body) begin
      head_q <= body_slot_q[body_rd_ptr_q];
    end else if (head_load && dp_wq_valid_i) begin
      head_q <= dp_wq_entry_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (body_push) begin
      body_slot_q[body_wr_ptr_q] <= dp_wq_entry_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_wr_ptr_q <= '0;
    end else if (body_push) begin
      body_wr_ptr_q <= (body_wr_ptr_q == LastSlot) ? '0 : body_wr_ptr_q + PtrW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_rd_ptr_q <= '0;
    end else if (body_pop) begin
      body_rd_ptr_q <= (body_rd_ptr_q == LastSlot) ? '0 : body_rd_ptr_q + PtrW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_count_q <= '0;
    end else if (body_push ^ body_pop) begin
      body_count_q <= body_push ? body_count_q + LevelW'(1) : body_count_q - LevelW'(1);
    end
  end

  // Port request: the head entry, when it carries a write.
  assign wq_arb_valid_o = head_valid_q && head_q.write;

  always_comb begin
    wq_arb_req_o          = '0;
    wq_arb_req_o.we       = 1'b1;
    wq_arb_req_o.addr     = head_q.addr;
    wq_arb_req_o.wdata    = head_q.codeword;
    wq_arb_req_o.tag.chan = head_q.chan;
  end

  // Events for the sequencer and the scheduler, all from the leaving entry.
  assign wq_seq_credit_o           = head_leave;
  assign wq_sched_retire_valid_o   = head_leave && head_q.last;
  assign wq_sched_retire_chan_o    = head_q.chan;
  assign wq_sched_retire_aborted_o = head_q.aborted;
  assign wq_sched_write_valid_o    = wq_arb_valid_o && arb_wq_grant_i;
  assign wq_sched_write_chan_o     = head_q.chan;

endmodule
