// Memory port of sram_edac: Wishbone B4 pipelined slave, decode and write
// protection at acceptance, and the in-order request queue, which is also the
// posted write buffer. Responses leave in request order from one flop set.
module sram_edac_mem_port
  import sram_edac_pkg::*;
#(
    parameter  int unsigned ADDR_W     = 19,
    parameter  int unsigned BANKS      = 2,
    parameter  int unsigned WBUF_DEPTH = 2,
    localparam int unsigned MemAddrW   = ADDR_W + 2
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Wishbone B4 pipelined slave
    input  logic                     mem_cyc_i,
    input  logic                     mem_stb_i,
    input  logic                     mem_we_i,
    input  logic      [MemAddrW-1:0] mem_adr_i,
    input  logic      [   DataW-1:0] mem_dat_i,
    input  logic      [         3:0] mem_sel_i,
    output logic      [   DataW-1:0] mem_dat_o,
    output logic                     mem_ack_o,
    output logic                     mem_err_o,
    output logic                     mem_stall_o,
    // Write protection
    input  logic      [         1:0] regs_mem_wp_en_i,
    input  logic      [MemAddrW-1:0] regs_mem_wp0_start_i,
    input  logic      [MemAddrW-1:0] regs_mem_wp0_end_i,
    input  logic      [MemAddrW-1:0] regs_mem_wp1_start_i,
    input  logic      [MemAddrW-1:0] regs_mem_wp1_end_i,
    output logic                     mem_regs_wp_valid_o,
    output logic      [MemAddrW-1:0] mem_regs_wp_addr_o,
    // Queue head to the pin sequencer
    output logic                     mem_seq_head_valid_o,
    output req_kind_e                mem_seq_head_kind_o,
    output logic      [MemAddrW-1:0] mem_seq_head_addr_o,
    output logic      [   CodeW-1:0] mem_seq_head_cw_o,
    output logic      [         3:0] mem_seq_head_sel_o,
    output logic      [   SlotW-1:0] mem_seq_head_slot_o,
    input  logic                     seq_mem_pop_i,
    // Results of reads and read-modify-writes
    input  logic                     seq_mem_done_i,
    input  logic      [   SlotW-1:0] seq_mem_done_slot_i,
    input  logic                     seq_mem_done_err_i,
    input  logic      [   DataW-1:0] seq_mem_done_data_i,
    output logic                     tmr_mismatch_o
);

  localparam logic [LevelW-1:0] Depth = LevelW'(WBUF_DEPTH);
  localparam logic [SlotW-1:0] LastSlot = SlotW'(WBUF_DEPTH - 1);

  function automatic logic [SlotW-1:0] next_slot(logic [SlotW-1:0] slot);
    return (slot == LastSlot) ? '0 : slot + SlotW'(1);
  endfunction

  // ---------------------------------------------------------------------------
  // Decode at acceptance
  // ---------------------------------------------------------------------------
  logic                  bus_accept;
  logic                  bus_unmapped;
  logic                  bus_in_wp0;
  logic                  bus_in_wp1;
  logic                  bus_protected;
  req_kind_e             bus_kind;
  logic                  bus_err;
  logic                  bus_ready;
  logic      [CodeW-1:0] bus_cw;
  logic                  stall_q;

  assign bus_accept = mem_cyc_i && mem_stb_i && !stall_q;
  assign bus_unmapped = (32'(mem_adr_i[MemAddrW-1:ADDR_W]) >= BANKS);
  assign bus_in_wp0 = regs_mem_wp_en_i[0] && (mem_adr_i >= regs_mem_wp0_start_i) &&
      (mem_adr_i <= regs_mem_wp0_end_i);
  assign bus_in_wp1 = regs_mem_wp_en_i[1] && (mem_adr_i >= regs_mem_wp1_start_i) &&
      (mem_adr_i <= regs_mem_wp1_end_i);
  assign bus_protected = mem_we_i && (bus_in_wp0 || bus_in_wp1);

  always_comb begin
    bus_err = 1'b0;
    if (bus_unmapped || bus_protected) begin
      bus_kind = REQ_NULL;
      bus_err  = 1'b1;
    end else if (!mem_we_i) begin
      bus_kind = REQ_READ;
    end else if (mem_sel_i == 4'hF) begin
      bus_kind = REQ_WRITE;
    end else if (mem_sel_i == 4'h0) begin
      bus_kind = REQ_NULL;
    end else begin
      bus_kind = REQ_RMW;
    end
  end

  // Posted writes and requests without a pin operation are answerable at once.
  assign bus_ready = (bus_kind == REQ_WRITE) || (bus_kind == REQ_NULL);

  // Write data is queued as a codeword, so it carries its own protection.
  sram_edac_enc u_enc (
      .data_i    (mem_dat_i),
      .codeword_o(bus_cw)
  );

  assign mem_regs_wp_valid_o = bus_accept && !bus_unmapped && bus_protected;
  assign mem_regs_wp_addr_o  = mem_adr_i;

  // ---------------------------------------------------------------------------
  // Queue pointers and levels, held in TMR. The occupied slots run from
  // free_ptr; the first n_rsp of them are answered, the first n_pin have gone
  // to the pin sequencer (or needed no pin operation).
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SlotW-1:0]  wr_ptr;
    logic [SlotW-1:0]  rsp_ptr;
    logic [SlotW-1:0]  pin_ptr;
    logic [SlotW-1:0]  free_ptr;
    logic [LevelW-1:0] count;
    logic [LevelW-1:0] n_rsp;
    logic [LevelW-1:0] n_pin;
  } queue_state_t;

  localparam queue_state_t QueueReset = '0;

  queue_state_t queue_q;
  queue_state_t queue_d;

  iv_tmr_reg #(
      .WIDTH      ($bits(queue_state_t)),
      .RESET_VALUE(QueueReset)
  ) u_queue_tmr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (queue_d),
      .q_o       (queue_q),
      .mismatch_o(tmr_mismatch_o)
  );

  // Slot payloads: reads keep their result in the data field until answered.
  typedef struct packed {
    req_kind_e           kind;
    logic                err;
    logic                ready;
    logic [MemAddrW-1:0] addr;
    logic [3:0]          sel;
    logic [CodeW-1:0]    cw;
  } slot_t;

  slot_t slot_q[WBUF_DEPTH];

  // ---------------------------------------------------------------------------
  // Head: the oldest request not yet at the pins, or the accepted request
  // itself when there is none
  // ---------------------------------------------------------------------------
  logic has_unpinned;
  logic has_unanswered;
  slot_t pin_entry;
  slot_t rsp_entry;
  logic skip_null;
  logic pin_event;

  assign has_unpinned   = (queue_q.n_pin < queue_q.count);
  assign has_unanswered = (queue_q.n_rsp < queue_q.count);
  // Slot selects by comparison, so every WBUF_DEPTH indexes exactly.
  always_comb begin
    pin_entry = slot_q[0];
    rsp_entry = slot_q[0];
    for (int unsigned slot = 1; slot < WBUF_DEPTH; slot++) begin
      if (queue_q.pin_ptr == SlotW'(slot)) begin
        pin_entry = slot_q[slot];
      end
      if (queue_q.rsp_ptr == SlotW'(slot)) begin
        rsp_entry = slot_q[slot];
      end
    end
  end

  // The pin sequencer takes no response fields; the response unit takes no
  // address, byte selects or check bits.
  logic unused_entry_fields;
  assign unused_entry_fields = ^{
      pin_entry.err,
      pin_entry.ready,
      rsp_entry.addr,
      rsp_entry.sel,
      rsp_entry.cw[CodeW-1:DataW]
  };
  assign skip_null = has_unpinned && (pin_entry.kind == REQ_NULL);

  always_comb begin
    if (has_unpinned) begin
      mem_seq_head_valid_o = !skip_null;
      mem_seq_head_kind_o  = pin_entry.kind;
      mem_seq_head_addr_o  = pin_entry.addr;
      mem_seq_head_cw_o    = pin_entry.cw;
      mem_seq_head_sel_o   = pin_entry.sel;
      mem_seq_head_slot_o  = queue_q.pin_ptr;
    end else begin
      mem_seq_head_valid_o = bus_accept && (bus_kind != REQ_NULL);
      mem_seq_head_kind_o  = bus_kind;
      mem_seq_head_addr_o  = mem_adr_i;
      mem_seq_head_cw_o    = bus_cw;
      mem_seq_head_sel_o   = mem_sel_i;
      mem_seq_head_slot_o  = queue_q.wr_ptr;
    end
  end

  assign pin_event = seq_mem_pop_i || skip_null ||
      (!has_unpinned && bus_accept && (bus_kind == REQ_NULL));

  // ---------------------------------------------------------------------------
  // Responses, in request order
  // ---------------------------------------------------------------------------
  logic             rsp_event;
  logic             rsp_err;
  logic [DataW-1:0] rsp_data;

  always_comb begin
    rsp_event = 1'b0;
    rsp_err   = 1'b0;
    rsp_data  = '0;
    if (has_unanswered) begin
      if (rsp_entry.ready) begin
        rsp_event = 1'b1;
        rsp_err   = rsp_entry.err;
        rsp_data  = (rsp_entry.kind == REQ_READ) ? rsp_entry.cw[DataW-1:0] : '0;
      end else if (seq_mem_done_i && (seq_mem_done_slot_i == queue_q.rsp_ptr)) begin
        rsp_event = 1'b1;
        rsp_err   = seq_mem_done_err_i;
        rsp_data  = seq_mem_done_data_i;
      end
    end else if (bus_accept && bus_ready) begin
      rsp_event = 1'b1;
      rsp_err   = bus_err;
    end
  end

  logic             ack_q;
  logic             err_q;
  logic [DataW-1:0] rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= 1'b0;
      err_q <= 1'b0;
    end else begin
      ack_q <= rsp_event && !rsp_err;
      err_q <= rsp_event && rsp_err;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (rsp_event) begin
      rdata_q <= rsp_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Pointer and level update; the oldest slot frees once it is both answered
  // and at the pins, in the same cycle as the later of the two
  // ---------------------------------------------------------------------------
  logic              push;
  logic [LevelW-1:0] count_add;
  logic [LevelW-1:0] rsp_add;
  logic [LevelW-1:0] pin_add;
  logic              free_slot;
  logic              stall_d;

  assign push = bus_accept;
  assign count_add = queue_q.count + LevelW'(push);
  assign rsp_add = queue_q.n_rsp + LevelW'(rsp_event);
  assign pin_add = queue_q.n_pin + LevelW'(pin_event);
  assign free_slot = (rsp_add != '0) && (pin_add != '0);

  always_comb begin
    queue_d = queue_q;
    if (push) begin
      queue_d.wr_ptr = next_slot(queue_q.wr_ptr);
    end
    if (rsp_event) begin
      queue_d.rsp_ptr = next_slot(queue_q.rsp_ptr);
    end
    if (pin_event) begin
      queue_d.pin_ptr = next_slot(queue_q.pin_ptr);
    end
    if (free_slot) begin
      queue_d.free_ptr = next_slot(queue_q.free_ptr);
    end
    queue_d.count = count_add - LevelW'(free_slot);
    queue_d.n_rsp = rsp_add - LevelW'(free_slot);
    queue_d.n_pin = pin_add - LevelW'(free_slot);
  end

  assign stall_d = (queue_d.count == Depth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= stall_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot payloads
  // ---------------------------------------------------------------------------
  for (genvar slot = 0; slot < WBUF_DEPTH; slot++) begin : g_slot
    logic slot_push;
    logic slot_done;

    assign slot_push = push && (queue_q.wr_ptr == SlotW'(slot));
    assign slot_done = seq_mem_done_i && (seq_mem_done_slot_i == SlotW'(slot));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_q[slot] <= '0;
      end else if (slot_push) begin
        slot_q[slot] <= '{
            kind: bus_kind,
            err: bus_err,
            ready: bus_ready,
            addr: mem_adr_i,
            sel: mem_sel_i,
            cw: bus_cw
        };
      end else if (slot_done) begin
        slot_q[slot].ready <= 1'b1;
        slot_q[slot].err <= seq_mem_done_err_i;
        slot_q[slot].cw[DataW-1:0] <= seq_mem_done_data_i;
      end
    end
  end

  assign mem_ack_o   = ack_q;
  assign mem_err_o   = err_q;
  assign mem_dat_o   = rdata_q;
  assign mem_stall_o = stall_q;

endmodule
