// Bound checker of sram_edac_mem_port: one ACK or ERR per accepted request,
// in request order and never without one outstanding; STALL exactly while
// the request queue is full; queue levels and pointers consistent; the pin
// sequencer takes requests in queue order and completes only live slots.
module sram_edac_mem_port_checker
  import sram_edac_pkg::*;
#(
    parameter  int unsigned ADDR_W     = 19,
    parameter  int unsigned BANKS      = 2,
    parameter  int unsigned WBUF_DEPTH = 2,
    localparam int unsigned MemAddrW   = ADDR_W + 2
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                mem_cyc_i,
    input logic                mem_stb_i,
    input logic                mem_we_i,
    input logic [         3:0] mem_sel_i,
    input logic [MemAddrW-1:0] mem_adr_i,
    input logic [   DataW-1:0] mem_dat_o,
    input logic                mem_ack_o,
    input logic                mem_err_o,
    input logic                mem_stall_o,
    input logic                mem_seq_head_valid_o,
    input logic [   SlotW-1:0] mem_seq_head_slot_o,
    input logic                seq_mem_pop_i,
    input logic                seq_mem_done_i,
    input logic [   SlotW-1:0] seq_mem_done_slot_i,
    input logic                seq_mem_done_err_i,
    input logic [   DataW-1:0] seq_mem_done_data_i,
    input logic [         1:0] regs_mem_wp_en_i,
    input logic [MemAddrW-1:0] regs_mem_wp0_start_i,
    input logic [MemAddrW-1:0] regs_mem_wp0_end_i,
    input logic [MemAddrW-1:0] regs_mem_wp1_start_i,
    input logic [MemAddrW-1:0] regs_mem_wp1_end_i,
    input logic                bus_ready,
    input logic [   SlotW-1:0] wr_ptr,
    input logic [   SlotW-1:0] rsp_ptr,
    input logic [   SlotW-1:0] pin_ptr,
    input logic [   SlotW-1:0] free_ptr,
    input logic [  LevelW-1:0] count,
    input logic [  LevelW-1:0] n_rsp,
    input logic [  LevelW-1:0] n_pin
);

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
  // Reference: requests accepted and not yet answered, and those answered
  // ---------------------------------------------------------------------------
  logic        bus_accept;
  logic        bus_response;
  int unsigned outstanding_q;
  int unsigned accepted_q;
  int unsigned answered_q;

  assign bus_accept   = mem_cyc_i && mem_stb_i && !mem_stall_o;
  assign bus_response = mem_ack_o || mem_err_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 0;
      accepted_q <= 0;
      answered_q <= 0;
    end else begin
      outstanding_q <= outstanding_q + (bus_accept ? 1 : 0) - (bus_response ? 1 : 0);
      accepted_q <= accepted_q + (bus_accept ? 1 : 0);
      answered_q <= answered_q + (bus_response ? 1 : 0);
    end
  end

  function automatic int unsigned ring(int unsigned first, int unsigned offset);
    return (first + offset) % WBUF_DEPTH;
  endfunction

  // Position of a completed slot in the queue, from its oldest slot.
  int unsigned done_offset;
  assign done_offset = (int'(seq_mem_done_slot_i) + WBUF_DEPTH - int'(free_ptr)) % WBUF_DEPTH;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_ack_err_exclusive :
  assert property (@(posedge clk_i) disable iff (checks_off) !(mem_ack_o && mem_err_o));

  // A response in a cycle answers a request accepted in an earlier cycle.
  a_no_response_without_request :
  assert property (@(posedge clk_i) disable iff (checks_off) bus_response |-> (outstanding_q != 0));

  a_stall_while_full :
  assert property (@(posedge clk_i) disable iff (checks_off)
      mem_stall_o == (int'(count) == WBUF_DEPTH));

  // Posted writes and requests refused at decode are answered in the cycle
  // after acceptance when nothing earlier is unanswered.
  a_posted_ack_next_cycle :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (bus_accept && bus_ready && (outstanding_q == 0)) |=> bus_response);

  a_posted_write_acked :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (bus_accept && mem_we_i && (mem_sel_i == 4'hF) && (outstanding_q == 0)) |=> bus_response);

  a_levels_bounded :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (int'(count) <= WBUF_DEPTH) && (n_rsp <= count) && (n_pin <= count));

  // The queue's unanswered slots are the accepted requests whose response
  // has not yet been seen on the bus, less the one showing this cycle.
  a_unanswered_level :
  assert property (@(posedge clk_i) disable iff (checks_off)
      int'(count) - int'(n_rsp) + (bus_response ? 1 : 0) == outstanding_q);

  a_pointers_follow_levels :
  assert property (@(posedge clk_i) disable iff (checks_off) (int'(wr_ptr) == ring(
      int'(free_ptr), int'(count)
  )) && (int'(rsp_ptr) == ring(
      int'(free_ptr), int'(n_rsp)
  )) && (int'(pin_ptr) == ring(
      int'(free_ptr), int'(n_pin)
  )) && (int'(free_ptr) < WBUF_DEPTH));

  // Requests reach the pin sequencer in queue order: the head is the first
  // slot not yet at the pins.
  a_head_in_order :
  assert property (@(posedge clk_i) disable iff (checks_off)
      mem_seq_head_valid_o |-> (mem_seq_head_slot_o == ((n_pin < count) ? pin_ptr : wr_ptr)));

  a_no_pop_without_head :
  assert property (@(posedge clk_i) disable iff (checks_off)
      seq_mem_pop_i |-> mem_seq_head_valid_o);

  // A result belongs to a slot that went to the pins and is not yet answered.
  a_done_slot_live :
  assert property (@(posedge clk_i) disable iff (checks_off)
      seq_mem_done_i |-> (done_offset >= int'(n_rsp)) && (done_offset < int'(n_pin)));

  c_full :
  cover property (@(posedge clk_i) disable iff (checks_off) mem_stall_o && mem_stb_i);

  c_posted_behind_read :
  cover property (@(posedge clk_i) disable iff (checks_off)
      bus_accept && bus_ready && (outstanding_q != 0));

  c_err :
  cover property (@(posedge clk_i) disable iff (checks_off) mem_err_o);

  // ---------------------------------------------------------------------------
  // Twins of the formal properties (sram_edac_mem_port)
  // ---------------------------------------------------------------------------
  // Existing twins: a_ack_err_exclusive p_ack_err_exclusive,
  // a_no_response_without_request p_no_response_without_request,
  // a_stall_while_full p_stall_while_full, a_levels_bounded p_levels_bounded,
  // a_unanswered_level p_unanswered_level, a_pointers_follow_levels
  // p_pointers_follow_levels, a_head_in_order p_head_in_order,
  // a_done_slot_live p_done_slot_live. a_no_pop_without_head is this proof's
  // assumption on the sequencer, proved as the sequencer's p_pop_only_valid_head.
  localparam int unsigned Slots = 2 ** SlotW;

  // Reference: every accepted request in acceptance order (its slot) and,
  // per slot, the expected response once known: at acceptance for refused
  // requests, posted writes and SEL = 0 writes (decoded here from the
  // specification's table), from the sequencer's result otherwise.
  logic             twin_refused;
  logic             twin_at_once;
  logic [SlotW-1:0] twin_order_q [Slots];
  logic [SlotW-1:0] twin_first_q;
  logic [SlotW-1:0] twin_last_q;
  logic [Slots-1:0] twin_known_q;
  logic [Slots-1:0] twin_err_q;
  logic [Slots-1:0] twin_read_q;
  logic [DataW-1:0] twin_data_q  [Slots];
  logic [SlotW-1:0] twin_front;

  assign twin_refused = (32'(mem_adr_i[MemAddrW-1:ADDR_W]) >= BANKS) || (mem_we_i &&
      ((regs_mem_wp_en_i[0] && (mem_adr_i >= regs_mem_wp0_start_i) &&
        (mem_adr_i <= regs_mem_wp0_end_i)) ||
       (regs_mem_wp_en_i[1] && (mem_adr_i >= regs_mem_wp1_start_i) &&
        (mem_adr_i <= regs_mem_wp1_end_i))));
  assign twin_at_once = twin_refused || (mem_we_i && ((mem_sel_i == 4'hF) || (mem_sel_i == 4'h0)));
  assign twin_front = twin_order_q[twin_first_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      twin_first_q <= '0;
      twin_last_q  <= '0;
      twin_known_q <= '0;
      twin_err_q   <= '0;
      twin_read_q  <= '0;
      for (int slot = 0; slot < Slots; slot++) begin
        twin_order_q[slot] <= '0;
        twin_data_q[slot]  <= '0;
      end
    end else begin
      if (seq_mem_done_i && !twin_known_q[seq_mem_done_slot_i]) begin
        twin_known_q[seq_mem_done_slot_i] <= 1'b1;
        twin_err_q[seq_mem_done_slot_i]   <= seq_mem_done_err_i;
        twin_data_q[seq_mem_done_slot_i]  <= seq_mem_done_data_i;
      end
      if (bus_accept) begin
        twin_order_q[twin_last_q] <= wr_ptr;
        twin_last_q               <= twin_last_q + SlotW'(1);
        twin_known_q[wr_ptr]      <= twin_at_once;
        twin_err_q[wr_ptr]        <= twin_refused;
        twin_read_q[wr_ptr]       <= !mem_we_i && !twin_refused;
      end
      if (bus_response) begin
        twin_first_q <= twin_first_q + SlotW'(1);
      end
    end
  end

  // Twin of p_outstanding_bounded.
  a_outstanding_bounded :
  assert property (@(posedge clk_i) disable iff (checks_off) outstanding_q <= WBUF_DEPTH);

  // Twin of p_response_in_order: each response is the oldest unanswered
  // request's, with its ERR and, for a read, its data.
  a_response_in_order :
  assert property (@(posedge clk_i) disable iff (checks_off)
      bus_response |-> twin_known_q[twin_front] && (mem_err_o == twin_err_q[twin_front]) &&
      (!twin_read_q[twin_front] || mem_err_o || (mem_dat_o == twin_data_q[twin_front])));

  // Twin of p_answer_when_due: the oldest unanswered request is answered as
  // soon as its response is known.
  a_answer_when_due :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (outstanding_q != 0) && twin_known_q[twin_front] |-> bus_response);
  // ---------------------------------------------------------------------------
  // End of the twins of the formal properties
  // ---------------------------------------------------------------------------

  logic unused_counts;
  assign unused_counts = ^{accepted_q, answered_q, ADDR_W};

endmodule

bind sram_edac_mem_port sram_edac_mem_port_checker #(
    .ADDR_W    (ADDR_W),
    .BANKS     (BANKS),
    .WBUF_DEPTH(WBUF_DEPTH)
) u_sram_edac_mem_port_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .mem_cyc_i           (mem_cyc_i),
    .mem_stb_i           (mem_stb_i),
    .mem_we_i            (mem_we_i),
    .mem_sel_i           (mem_sel_i),
    .mem_adr_i           (mem_adr_i),
    .mem_dat_o           (mem_dat_o),
    .mem_ack_o           (mem_ack_o),
    .mem_err_o           (mem_err_o),
    .mem_stall_o         (mem_stall_o),
    .mem_seq_head_valid_o(mem_seq_head_valid_o),
    .mem_seq_head_slot_o (mem_seq_head_slot_o),
    .seq_mem_pop_i       (seq_mem_pop_i),
    .seq_mem_done_i      (seq_mem_done_i),
    .seq_mem_done_slot_i (seq_mem_done_slot_i),
    .seq_mem_done_err_i  (seq_mem_done_err_i),
    .seq_mem_done_data_i (seq_mem_done_data_i),
    .regs_mem_wp_en_i    (regs_mem_wp_en_i),
    .regs_mem_wp0_start_i(regs_mem_wp0_start_i),
    .regs_mem_wp0_end_i  (regs_mem_wp0_end_i),
    .regs_mem_wp1_start_i(regs_mem_wp1_start_i),
    .regs_mem_wp1_end_i  (regs_mem_wp1_end_i),
    .bus_ready           (bus_ready),
    .wr_ptr              (queue_q.wr_ptr),
    .rsp_ptr             (queue_q.rsp_ptr),
    .pin_ptr             (queue_q.pin_ptr),
    .free_ptr            (queue_q.free_ptr),
    .count               (queue_q.count),
    .n_rsp               (queue_q.n_rsp),
    .n_pin               (queue_q.n_pin)
);
