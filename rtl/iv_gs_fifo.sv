// Gather/scatter queue: DEPTH entries of WIDTH payload bits in plain flops,
// each with an even parity bit, TMR pointers and counts, a flush that empties
// it. With HEAD_REG the oldest entry sits in a TMR head register and is
// checked on its way there; without it the head is the slot at the read
// pointer, checked where the owner reads it. Push while full and pop while
// empty are the owner's to prevent (asserted by the unit's checker).
module iv_gs_fifo #(
    parameter int unsigned DEPTH    = 4,
    parameter int unsigned WIDTH    = 1,
    parameter bit          HEAD_REG = 1'b0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         flush_i,
    input  logic                         push_i,
    input  logic [            WIDTH-1:0] push_data_i,
    input  logic                         pop_i,
    output logic                         head_valid_o,
    output logic [            WIDTH-1:0] head_data_o,
    // HEAD_REG: the head entry failed its check on the way from its slot
    // (registered). Otherwise: the slot at the read pointer fails its check
    // now (combinational, for the owner to register).
    output logic                         head_perr_o,
    // HEAD_REG: an entry failed its check in this cycle's move into the head.
    output logic                         found_o,
    output logic [$clog2(DEPTH + 1)-1:0] count_o,
    output logic [    $clog2(DEPTH)-1:0] rd_ptr_o,
    output logic [    $clog2(DEPTH)-1:0] wr_ptr_o,
    output logic                         tmr_mismatch_o
);

  // The ring holds every entry, or every entry but the head.
  localparam int unsigned RingDepth = HEAD_REG ? DEPTH - 1 : DEPTH;
  localparam int unsigned PtrW = (RingDepth > 1) ? $clog2(RingDepth) : 1;
  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam logic [PtrW-1:0] LastSlot = PtrW'(RingDepth - 1);

  if (DEPTH < 2) begin : gen_bad_depth
    $error("iv_gs_fifo: DEPTH must be at least 2");
  end

  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] ring_count_q;
  // Payload slots, {parity, payload}: the parity bit is the XOR of the
  // payload, so a stored slot XORs to zero. Plain flops without reset: a slot
  // is read only after a push wrote it.
  logic [WIDTH:0] slot_q[RingDepth];
  logic rd_ptr_mismatch;
  logic wr_ptr_mismatch;
  logic count_mismatch;
  logic ring_count_mismatch;
  logic head_mismatch;

  // Ring traffic. With a head register a push goes to the head when the ring
  // is empty and the head is free (empty, or leaving), otherwise to the ring;
  // a pop or an empty head refills the head from the ring. The ring slot is
  // written whenever the push might go there, so its write enables never wait
  // on the reader's pop decision; only the pointer and count do.
  logic ring_push;
  logic ring_pop;
  logic ring_write;
  logic head_load;
  logic head_from_ring;
  logic head_valid;
  logic [WIDTH:0] rd_slot;
  logic rd_slot_bad;

  assign rd_slot     = slot_q[rd_ptr_q];
  assign rd_slot_bad = ^rd_slot;

  if (HEAD_REG) begin : gen_head_traffic
    logic ring_empty;
    logic head_free;
    assign ring_empty     = (ring_count_q == '0);
    assign head_free      = !head_valid || pop_i;
    assign head_from_ring = head_free && !ring_empty;
    assign head_load      = push_i && ring_empty && head_free;
    assign ring_push      = push_i && !head_load;
    assign ring_write     = push_i && (head_valid || !ring_empty);
    assign ring_pop       = head_from_ring;
  end else begin : gen_ring_traffic
    assign head_load      = 1'b0;
    assign head_from_ring = 1'b0;
    assign ring_push      = push_i;
    assign ring_write     = push_i;
    assign ring_pop       = pop_i;
  end

  for (genvar slot = 0; slot < RingDepth; slot++) begin : gen_slot
    logic slot_write;
    assign slot_write = ring_write && (wr_ptr_q == PtrW'(slot));

    always_ff @(posedge clk_i) begin
      if (slot_write) begin
        slot_q[slot] <= {^push_data_i, push_data_i};
      end
    end
  end

  logic [  PtrW-1:0] rd_ptr_d;
  logic [  PtrW-1:0] wr_ptr_d;
  logic [CountW-1:0] count_d;
  logic [CountW-1:0] ring_count_d;
  logic              rd_ptr_en;
  logic              count_en;
  logic              ring_count_en;

  assign wr_ptr_d = (wr_ptr_q == LastSlot) ? '0 : wr_ptr_q + PtrW'(1);

  // A flush leaves the queue empty at the write pointer, so slots written in
  // the same cycle are dropped as well.
  always_comb begin
    if (flush_i) begin
      rd_ptr_d = ring_push ? wr_ptr_d : wr_ptr_q;
    end else begin
      rd_ptr_d = (rd_ptr_q == LastSlot) ? '0 : rd_ptr_q + PtrW'(1);
    end
  end

  assign rd_ptr_en     = flush_i || ring_pop;
  assign count_d       = flush_i ? '0 : count_q + CountW'(push_i) - CountW'(pop_i);
  assign count_en      = flush_i || push_i || pop_i;
  assign ring_count_d  = flush_i ? '0 : ring_count_q + CountW'(ring_push) - CountW'(ring_pop);
  assign ring_count_en = flush_i || ring_push || ring_pop;

  iv_tmr_reg #(
      .WIDTH(PtrW)
  ) u_rd_ptr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (rd_ptr_en),
      .d_i       (rd_ptr_d),
      .q_o       (rd_ptr_q),
      .mismatch_o(rd_ptr_mismatch)
  );

  iv_tmr_reg #(
      .WIDTH(PtrW)
  ) u_wr_ptr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (ring_push),
      .d_i       (wr_ptr_d),
      .q_o       (wr_ptr_q),
      .mismatch_o(wr_ptr_mismatch)
  );

  iv_tmr_reg #(
      .WIDTH(CountW)
  ) u_count (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (count_en),
      .d_i       (count_d),
      .q_o       (count_q),
      .mismatch_o(count_mismatch)
  );

  // The ring's own count exists only beside a head register.
  if (HEAD_REG) begin : gen_ring_count
    iv_tmr_reg #(
        .WIDTH(CountW)
    ) u_ring_count (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .en_i      (ring_count_en),
        .d_i       (ring_count_d),
        .q_o       (ring_count_q),
        .mismatch_o(ring_count_mismatch)
    );
  end else begin : gen_ring_is_all
    assign ring_count_q        = count_q;
    assign ring_count_mismatch = 1'b0;
    logic unused_ring_count;
    assign unused_ring_count = ring_count_en ^ (|ring_count_d);
  end

  // The head register is TMR: its entry steers the owner at once, so it is
  // checked before it gets there (the slot's parity on the move from the
  // ring) and voted while it waits. An entry pushed straight into the head
  // was never stored and needs no check.
  if (HEAD_REG) begin : gen_head
    logic [WIDTH:0] head_q;
    logic [WIDTH:0] head_d;
    logic           head_valid_q;
    logic           head_en;
    logic           head_valid_en;
    logic           head_valid_mismatch;
    logic           head_data_mismatch;

    assign head_en       = head_load || head_from_ring;
    assign head_valid_en = flush_i || head_en || pop_i;
    assign head_d        = head_from_ring ? {rd_slot_bad, rd_slot[WIDTH-1:0]} : {1'b0, push_data_i};

    iv_tmr_reg #(
        .WIDTH(1)
    ) u_head_valid (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .en_i      (head_valid_en),
        .d_i       (!flush_i && head_en),
        .q_o       (head_valid_q),
        .mismatch_o(head_valid_mismatch)
    );

    iv_tmr_reg #(
        .WIDTH(WIDTH + 1)
    ) u_head (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .en_i      (head_en),
        .d_i       (head_d),
        .q_o       (head_q),
        .mismatch_o(head_data_mismatch)
    );

    assign head_valid    = head_valid_q;
    assign head_data_o   = head_q[WIDTH-1:0];
    assign head_perr_o   = head_q[WIDTH];
    assign found_o       = head_from_ring && rd_slot_bad && !flush_i;
    assign head_mismatch = head_valid_mismatch | head_data_mismatch;
  end else begin : gen_no_head
    assign head_valid    = (count_q != '0);
    assign head_data_o   = rd_slot[WIDTH-1:0];
    assign head_perr_o   = rd_slot_bad;
    assign found_o       = 1'b0;
    assign head_mismatch = 1'b0;
    // Without a head register every entry is in the ring.
    logic unused_head;
    assign unused_head = head_load ^ head_from_ring;
  end

  assign head_valid_o = head_valid;
  assign count_o = count_q;
  assign rd_ptr_o = $clog2(DEPTH)'(rd_ptr_q);
  assign wr_ptr_o = $clog2(DEPTH)'(wr_ptr_q);
  assign tmr_mismatch_o = rd_ptr_mismatch | wr_ptr_mismatch | count_mismatch |
      ring_count_mismatch | head_mismatch;

endmodule
