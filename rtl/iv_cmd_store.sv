// Command store: the FIFO entries behind every channel's head register in one
// single-port SRAM, two Hsiao codewords (rows) per entry. Pushes pass through
// a one-entry push buffer that has the port first; head refills (round-robin)
// read the rows into capture flops and a corrector that loads the head
// register.
module iv_cmd_store
  import iv_pkg::*;
#(
    parameter  int unsigned CHANNELS   = 8,
    parameter  int unsigned FIFO_DEPTH = 4,
    // Store slots of one channel: one per ring position of its FIFO
    localparam int unsigned SlotW      = $clog2(FIFO_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // Front end push (the command is encoded once here for every FIFO)
    input  logic [CHANNELS-1:0] fe_fifo_push_i,
    input  cmd_t                fe_fifo_cmd_i,
    output logic [   CodeW-1:0] store_fifo_push_lo_o,
    output logic [   CodeW-1:0] store_fifo_push_hi_o,
    output logic                store_fe_busy_o,

    // FIFOs: store pushes and refill reads
    input  logic [CHANNELS-1:0] fifo_store_push_i,
    input  logic [   SlotW-1:0] fifo_store_wr_slot_i          [CHANNELS],
    input  logic [CHANNELS-1:0] fifo_store_rd_req_i,
    input  logic [CHANNELS-1:0] fifo_store_rd_hi_i,
    input  logic [   SlotW-1:0] fifo_store_rd_slot_i          [CHANNELS],
    output logic [CHANNELS-1:0] store_fifo_rd_grant_o,
    output logic [CHANNELS-1:0] store_fifo_rsp_valid_o,
    output logic                store_fifo_rsp_hi_o,
    output logic [   CodeW-1:0] store_fifo_rsp_codeword_o,
    output logic                store_fifo_rsp_corrected_o,
    output logic                store_fifo_rsp_uncorrectable_o,

    output logic tmr_mismatch_o
);

  localparam int unsigned Words = CHANNELS * FIFO_DEPTH * 2;
  localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1;

  if ((FIFO_DEPTH != 2) && (FIFO_DEPTH != 4) && (FIFO_DEPTH != 8)) begin : gen_bad_depth
    $error("iv_cmd_store: FIFO_DEPTH must be 2, 4 or 8");
  end
  if ((CHANNELS < 1) || (CHANNELS > MaxChannels)) begin : gen_bad_channels
    $error("iv_cmd_store: CHANNELS must be 1 to 8");
  end

  // Row of the low half of a channel's store slot; the high half is the
  // row after it.
  function automatic logic [AddrW-1:0] lo_row(int unsigned chan, logic [SlotW-1:0] slot);
    return AddrW'((chan * FIFO_DEPTH + int'(slot)) * 2);
  endfunction

  // ---------------------------------------------------------------------------
  // Push encoders, shared by the head registers and the push buffer
  // ---------------------------------------------------------------------------
  logic [CodeW-1:0] push_lo_codeword;
  logic [CodeW-1:0] push_hi_codeword;

  iv_secded_enc u_push_lo_enc (
      .data_i    (fe_fifo_cmd_i[DataW-1:0]),
      .codeword_o(push_lo_codeword)
  );

  iv_secded_enc u_push_hi_enc (
      .data_i    (fe_fifo_cmd_i[2*DataW-1:DataW]),
      .codeword_o(push_hi_codeword)
  );

  assign store_fifo_push_lo_o = push_lo_codeword;
  assign store_fifo_push_hi_o = push_hi_codeword;

  // ---------------------------------------------------------------------------
  // Push buffer: one entry, written in the two cycles after its push
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    BUF_EMPTY = 2'd0,
    BUF_LO    = 2'd1,  // both halves to write; the low half this cycle
    BUF_HI    = 2'd2   // the high half to write this cycle
  } buf_state_e;

  buf_state_e             buf_state_q;
  buf_state_e             buf_state_d;
  logic       [      1:0] buf_state_raw;
  logic                   buf_state_mismatch;
  logic       [AddrW-1:0] buf_row_q;
  logic       [AddrW-1:0] buf_row_d;
  logic                   buf_row_mismatch;
  logic                   buf_load;
  logic                   buf_accept;
  logic       [CodeW-1:0] buf_lo_q;
  logic       [CodeW-1:0] buf_hi_q;

  // A store push is taken in the buffer's empty and last-write states: the
  // high half leaves in the same cycle. While busy the FIFOs refuse a push
  // that would go to the store, and the front end holds the bus.
  assign buf_accept = |fifo_store_push_i;

  always_comb begin
    unique case (buf_state_q)
      BUF_LO:  buf_state_d = BUF_HI;
      BUF_HI:  buf_state_d = buf_accept ? BUF_LO : BUF_EMPTY;
      default: buf_state_d = buf_accept ? BUF_LO : BUF_EMPTY;
    endcase
  end

  iv_tmr_reg #(
      .WIDTH($bits(buf_state_e)),
      .RESET_VALUE(BUF_EMPTY)
  ) u_buf_state_tmr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (buf_state_d),
      .q_o       (buf_state_raw),
      .mismatch_o(buf_state_mismatch)
  );

  assign buf_state_q = buf_state_e'(buf_state_raw);

  // Busy only while the buffer still holds both halves: pushes in CMD_LO and
  // CMD_HI pairs never meet it, back-to-back CMD_HI writes lose one bus
  // cycle. Refills wait for the buffer; each store push delays one by at
  // most two cycles, and store pushes stop once the store is full.
  assign store_fe_busy_o = (buf_state_q == BUF_LO);

  // The payload and its row load on any push outside BUF_LO: the enable
  // waits only for the front end's push decode, not for the FIFOs' choice
  // between the head register and the store. A push that goes to a head
  // register leaves an unused copy here.
  assign buf_load = (|fe_fifo_push_i) && (buf_state_q != BUF_LO);

  always_comb begin
    buf_row_d = '0;
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      if (fe_fifo_push_i[chan]) begin
        buf_row_d = buf_row_d | lo_row(chan, fifo_store_wr_slot_i[chan]);
      end
    end
  end

  iv_tmr_reg #(
      .WIDTH(AddrW),
      .RESET_VALUE('0)
  ) u_buf_row_tmr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (buf_load),
      .d_i       (buf_row_d),
      .q_o       (buf_row_q),
      .mismatch_o(buf_row_mismatch)
  );

  // Payload: SECDED codewords, no reset (qualified by the buffer state).
  always_ff @(posedge clk_i) begin
    if (buf_load) begin
      buf_lo_q <= push_lo_codeword;
      buf_hi_q <= push_hi_codeword;
    end
  end

  // ---------------------------------------------------------------------------
  // Port: push buffer first, then the high half of a started refill, then
  // the low half of a new one (lowest channel first)
  // ---------------------------------------------------------------------------
  logic                buf_write;
  logic [CHANNELS-1:0] hi_req;
  logic [CHANNELS-1:0] lo_req;
  logic [CHANNELS-1:0] rd_grant;
  logic [   AddrW-1:0] rd_row;
  logic                rd_hi;
  logic [   ChanW-1:0] rd_chan;
  logic                port_cs;
  logic                port_we;
  logic [   AddrW-1:0] port_addr;
  logic [   CodeW-1:0] port_wdata;
  logic [   CodeW-1:0] port_rdata;

  assign buf_write = (buf_state_q == BUF_LO) || (buf_state_q == BUF_HI);
  assign hi_req = fifo_store_rd_req_i & fifo_store_rd_hi_i;
  assign lo_req = fifo_store_rd_req_i & ~fifo_store_rd_hi_i;

  // A refill's high half ranks above other refills' low halves, so one
  // refill finishes before the next starts and at most one waits for its
  // high half. New refills go round-robin from the channel after the last
  // one started, so each waits for at most CHANNELS - 1 others.
  logic [   ChanW-1:0] rr_next_q;
  logic [   ChanW-1:0] rr_next_d;
  logic                rr_next_en;
  logic                rr_mismatch;
  logic [CHANNELS-1:0] lo_req_after;
  logic [CHANNELS-1:0] lo_pick_from;

  always_comb begin
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      lo_req_after[chan] = lo_req[chan] && (ChanW'(chan) >= rr_next_q);
    end
  end

  assign lo_pick_from = (|lo_req_after) ? lo_req_after : lo_req;

  always_comb begin
    rd_grant = '0;
    if (!buf_write) begin
      if (|hi_req) begin
        for (int chan = CHANNELS - 1; chan >= 0; chan--) begin
          if (hi_req[chan]) begin
            rd_grant = CHANNELS'(1) << chan;
          end
        end
      end else begin
        for (int chan = CHANNELS - 1; chan >= 0; chan--) begin
          if (lo_pick_from[chan]) begin
            rd_grant = CHANNELS'(1) << chan;
          end
        end
      end
    end
  end

  assign rr_next_en = |(rd_grant & lo_req);
  assign rr_next_d  = (int'(rd_chan) == CHANNELS - 1) ? '0 : rd_chan + ChanW'(1);

  iv_tmr_reg #(
      .WIDTH(ChanW),
      .RESET_VALUE('0)
  ) u_rr_next_tmr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (rr_next_en),
      .d_i       (rr_next_d),
      .q_o       (rr_next_q),
      .mismatch_o(rr_mismatch)
  );

  always_comb begin
    rd_row  = '0;
    rd_hi   = 1'b0;
    rd_chan = '0;
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      if (rd_grant[chan]) begin
        rd_row = rd_row | lo_row(chan, fifo_store_rd_slot_i[chan]) |
            AddrW'(fifo_store_rd_hi_i[chan]);
        rd_hi = rd_hi | fifo_store_rd_hi_i[chan];
        rd_chan = rd_chan | ChanW'(chan);
      end
    end
  end

  assign store_fifo_rd_grant_o = rd_grant;

  assign port_cs = buf_write || (|rd_grant);
  assign port_we = buf_write;
  assign port_addr = buf_write ? (buf_row_q | AddrW'(buf_state_q == BUF_HI)) : rd_row;
  assign port_wdata = (buf_state_q == BUF_HI) ? buf_hi_q : buf_lo_q;

  iv_store_sram_wrap #(
      .WORDS(Words)
  ) u_wrap (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cs_i   (port_cs),
      .we_i   (port_we),
      .addr_i (port_addr),
      .wdata_i(port_wdata),
      .rdata_o(port_rdata)
  );

  // ---------------------------------------------------------------------------
  // Read pipeline: MEM (macro access), RDC (capture flops), then the
  // corrector into the head register
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic             valid;
    logic [ChanW-1:0] chan;
    logic             hi;
  } rd_tag_t;

  rd_tag_t mem_tag_d;
  rd_tag_t mem_tag_q;
  rd_tag_t rdc_tag_q;
  logic    mem_tag_mismatch;
  logic    rdc_tag_mismatch;

  assign mem_tag_d = '{valid: |rd_grant, chan: rd_chan, hi: rd_hi};

  iv_tmr_reg #(
      .WIDTH($bits(rd_tag_t)),
      .RESET_VALUE('0)
  ) u_mem_tag_tmr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (mem_tag_d),
      .q_o       (mem_tag_q),
      .mismatch_o(mem_tag_mismatch)
  );

  iv_tmr_reg #(
      .WIDTH($bits(rd_tag_t)),
      .RESET_VALUE('0)
  ) u_rdc_tag_tmr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (mem_tag_q),
      .q_o       (rdc_tag_q),
      .mismatch_o(rdc_tag_mismatch)
  );

  // The macro's output goes straight into these flops: its clock-to-output
  // takes half the period at the slow corner. No reset (qualified by the tag).
  logic [CodeW-1:0] rdc_codeword_q;

  always_ff @(posedge clk_i) begin
    if (mem_tag_q.valid) begin
      rdc_codeword_q <= port_rdata;
    end
  end

  logic [ DataW-1:0] rdc_data_unused;
  logic [CheckW-1:0] rdc_syndrome_unused;

  iv_secded_dec u_rdc_dec (
      .codeword_i     (rdc_codeword_q),
      .data_o         (rdc_data_unused),
      .codeword_o     (store_fifo_rsp_codeword_o),
      .syndrome_o     (rdc_syndrome_unused),
      .corrected_o    (store_fifo_rsp_corrected_o),
      .uncorrectable_o(store_fifo_rsp_uncorrectable_o)
  );

  always_comb begin
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      store_fifo_rsp_valid_o[chan] = rdc_tag_q.valid && (rdc_tag_q.chan == ChanW'(chan));
    end
  end

  assign store_fifo_rsp_hi_o = rdc_tag_q.hi;

  assign tmr_mismatch_o = buf_state_mismatch || buf_row_mismatch || rr_mismatch ||
      mem_tag_mismatch || rdc_tag_mismatch;

endmodule
