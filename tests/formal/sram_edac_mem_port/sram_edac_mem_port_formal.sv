// Formal wrapper of sram_edac_mem_port at NUM_DEPTHS values of WBUF_DEPTH
// from FIRST_DEPTH, an instance each with its own inputs: one ACK or ERR per
// accepted request, in request order and as soon as due (an arbitrary
// accepted request is tracked to its response), STALL exactly while the
// queue is full, levels and pointers consistent. The pin sequencer is its handshake: it pops only a
// valid head and reports each popped read or read-modify-write once, in pop
// order, when it chooses.
module sram_edac_mem_port_formal
  import sram_edac_pkg::*;
#(
    parameter  int unsigned ADDR_W      = 19,
    parameter  int unsigned BANKS       = 2,
    parameter  int unsigned FIRST_DEPTH = 1,
    parameter  int unsigned NUM_DEPTHS  = 4,
    localparam int unsigned MemAddrW    = ADDR_W + 2
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic [NUM_DEPTHS-1:0]               mem_cyc_i,
    input logic [NUM_DEPTHS-1:0]               mem_stb_i,
    input logic [NUM_DEPTHS-1:0]               mem_we_i,
    input logic [NUM_DEPTHS-1:0][MemAddrW-1:0] mem_adr_i,
    input logic [NUM_DEPTHS-1:0][   DataW-1:0] mem_dat_i,
    input logic [NUM_DEPTHS-1:0][         3:0] mem_sel_i,
    input logic [NUM_DEPTHS-1:0][         1:0] regs_mem_wp_en_i,
    input logic [NUM_DEPTHS-1:0][MemAddrW-1:0] regs_mem_wp0_start_i,
    input logic [NUM_DEPTHS-1:0][MemAddrW-1:0] regs_mem_wp0_end_i,
    input logic [NUM_DEPTHS-1:0][MemAddrW-1:0] regs_mem_wp1_start_i,
    input logic [NUM_DEPTHS-1:0][MemAddrW-1:0] regs_mem_wp1_end_i,
    // Sequencer model: pop the head, report the oldest popped read now
    input logic [NUM_DEPTHS-1:0]               seq_pop_i,
    input logic [NUM_DEPTHS-1:0]               seq_done_now_i,
    input logic [NUM_DEPTHS-1:0]               seq_done_err_i,
    input logic [NUM_DEPTHS-1:0][   DataW-1:0] seq_done_data_i,
    // Pick the request accepted this cycle as the tracked one
    input logic [NUM_DEPTHS-1:0]               track_pick_i
);

  localparam int unsigned CountW = LevelW + 1;

  // The proof starts in reset.
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
  end

  for (genvar depth_index = 0; depth_index < NUM_DEPTHS; depth_index++) begin : g_depth
    localparam int unsigned Depth = FIRST_DEPTH + depth_index;

    logic                     cyc;
    logic                     stb;
    logic                     we;
    logic      [MemAddrW-1:0] adr;
    logic      [         3:0] sel;
    logic      [         1:0] wp_en;
    logic      [MemAddrW-1:0] wp0_start;
    logic      [MemAddrW-1:0] wp0_end;
    logic      [MemAddrW-1:0] wp1_start;
    logic      [MemAddrW-1:0] wp1_end;
    logic                     pop;
    logic      [   DataW-1:0] mem_dat;
    logic                     mem_ack;
    logic                     mem_err;
    logic                     mem_stall;
    logic                     wp_valid_unused;
    logic      [MemAddrW-1:0] wp_addr_unused;
    logic                     head_valid;
    req_kind_e                head_kind;
    logic      [MemAddrW-1:0] head_addr_unused;
    logic      [   CodeW-1:0] head_cw_unused;
    logic      [         3:0] head_sel_unused;
    logic      [   SlotW-1:0] head_slot;
    logic                     seq_done;
    logic      [   SlotW-1:0] seq_done_slot;
    logic                     tmr_mismatch_unused;

    assign cyc       = mem_cyc_i[depth_index];
    assign stb       = mem_stb_i[depth_index];
    assign we        = mem_we_i[depth_index];
    assign adr       = mem_adr_i[depth_index];
    assign sel       = mem_sel_i[depth_index];
    assign wp_en     = regs_mem_wp_en_i[depth_index];
    assign wp0_start = regs_mem_wp0_start_i[depth_index];
    assign wp0_end   = regs_mem_wp0_end_i[depth_index];
    assign wp1_start = regs_mem_wp1_start_i[depth_index];
    assign wp1_end   = regs_mem_wp1_end_i[depth_index];
    assign pop       = seq_pop_i[depth_index];

    sram_edac_mem_port #(
        .ADDR_W    (ADDR_W),
        .BANKS     (BANKS),
        .WBUF_DEPTH(Depth)
    ) dut (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .mem_cyc_i           (cyc),
        .mem_stb_i           (stb),
        .mem_we_i            (we),
        .mem_adr_i           (adr),
        .mem_dat_i           (mem_dat_i[depth_index]),
        .mem_sel_i           (sel),
        .mem_dat_o           (mem_dat),
        .mem_ack_o           (mem_ack),
        .mem_err_o           (mem_err),
        .mem_stall_o         (mem_stall),
        .regs_mem_wp_en_i    (wp_en),
        .regs_mem_wp0_start_i(wp0_start),
        .regs_mem_wp0_end_i  (wp0_end),
        .regs_mem_wp1_start_i(wp1_start),
        .regs_mem_wp1_end_i  (wp1_end),
        .mem_regs_wp_valid_o (wp_valid_unused),
        .mem_regs_wp_addr_o  (wp_addr_unused),
        .mem_seq_head_valid_o(head_valid),
        .mem_seq_head_kind_o (head_kind),
        .mem_seq_head_addr_o (head_addr_unused),
        .mem_seq_head_cw_o   (head_cw_unused),
        .mem_seq_head_sel_o  (head_sel_unused),
        .mem_seq_head_slot_o (head_slot),
        .seq_mem_pop_i       (pop),
        .seq_mem_done_i      (seq_done),
        .seq_mem_done_slot_i (seq_done_slot),
        .seq_mem_done_err_i  (seq_done_err_i[depth_index]),
        .seq_mem_done_data_i (seq_done_data_i[depth_index]),
        .tmr_mismatch_o      (tmr_mismatch_unused)
    );

    // Sequencer model: the popped reads and read-modify-writes not yet
    // reported, oldest first (a posted write is answered at acceptance).
    logic [ SlotW-1:0] seq_slot_q  [Depth];
    logic [CountW-1:0] seq_count_q;
    logic              seq_push;

    assign seq_push      = pop && (head_kind != REQ_WRITE);
    assign seq_done      = seq_done_now_i[depth_index] && (seq_count_q != '0);
    assign seq_done_slot = seq_slot_q[0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seq_count_q <= '0;
        for (int entry = 0; entry < Depth; entry++) begin
          seq_slot_q[entry] <= '0;
        end
      end else begin
        seq_count_q <= seq_count_q + CountW'(seq_push) - CountW'(seq_done);
        for (int entry = 0; entry < Depth; entry++) begin
          if (seq_done) begin
            if (entry + 1 < Depth) begin
              seq_slot_q[entry] <= seq_slot_q[entry+1];
            end
            if (seq_push && (CountW'(entry + 1) == seq_count_q)) begin
              seq_slot_q[entry] <= head_slot;
            end
          end else if (seq_push && (CountW'(entry) == seq_count_q)) begin
            seq_slot_q[entry] <= head_slot;
          end
        end
      end
    end

    // Decode at acceptance, from the specification's table: refused
    // requests, posted writes and SEL = 0 writes are answered without a
    // result from the pins.
    logic bus_accept;
    logic bus_response;
    logic bus_unmapped;
    logic bus_in_wp0;
    logic bus_in_wp1;
    logic bus_refused;
    logic bus_at_once;

    assign bus_accept   = cyc && stb && !mem_stall;
    assign bus_response = mem_ack || mem_err;
    assign bus_unmapped = (32'(adr[MemAddrW-1:ADDR_W]) >= BANKS);
    assign bus_in_wp0   = wp_en[0] && (adr >= wp0_start) && (adr <= wp0_end);
    assign bus_in_wp1   = wp_en[1] && (adr >= wp1_start) && (adr <= wp1_end);
    assign bus_refused  = bus_unmapped || (we && (bus_in_wp0 || bus_in_wp1));
    assign bus_at_once  = bus_refused || (we && ((sel == 4'hF) || (sel == 4'h0)));

    // Requests accepted and not yet answered.
    logic [CountW-1:0] outstanding_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outstanding_q <= '0;
      end else begin
        outstanding_q <= outstanding_q + CountW'(bus_accept) - CountW'(bus_response);
      end
    end

    // Tracked request: the responses still ahead of it, its slot, whether it
    // is a read, and its expected response once known (at acceptance for the
    // requests answered at once, from its result otherwise).
    logic              tracking_q;
    logic [CountW-1:0] ahead_q;
    logic [ SlotW-1:0] tracked_slot_q;
    logic              tracked_read_q;
    logic              expect_known_q;
    logic              expect_err_q;
    logic [ DataW-1:0] expect_data_q;
    logic              tracked_answer;

    assign tracked_answer = tracking_q && (ahead_q == '0) && bus_response;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tracking_q     <= 1'b0;
        ahead_q        <= '0;
        tracked_slot_q <= '0;
        tracked_read_q <= 1'b0;
        expect_known_q <= 1'b0;
        expect_err_q   <= 1'b0;
        expect_data_q  <= '0;
      end else if (!tracking_q) begin
        if (bus_accept && track_pick_i[depth_index]) begin
          tracking_q     <= 1'b1;
          ahead_q        <= outstanding_q - CountW'(bus_response);
          tracked_slot_q <= dut.queue_q.wr_ptr;
          tracked_read_q <= !we && !bus_refused;
          expect_known_q <= bus_at_once;
          expect_err_q   <= bus_refused;
          expect_data_q  <= '0;
        end
      end else if (tracked_answer) begin
        tracking_q <= 1'b0;
      end else begin
        if (bus_response) begin
          ahead_q <= ahead_q - CountW'(1);
        end
        if (!expect_known_q && seq_done && (seq_done_slot == tracked_slot_q)) begin
          expect_known_q <= 1'b1;
          expect_err_q   <= seq_done_err_i[depth_index];
          expect_data_q  <= seq_done_data_i[depth_index];
        end
      end
    end

    // Queue state, and the expected pointers: each runs its level ahead of
    // the oldest slot, around the ring.
    logic [SlotW-1:0] wr_ptr;
    logic [SlotW-1:0] rsp_ptr;
    logic [SlotW-1:0] pin_ptr;
    logic [SlotW-1:0] free_ptr;
    logic [LevelW-1:0] count;
    logic [LevelW-1:0] n_rsp;
    logic [LevelW-1:0] n_pin;
    logic [SlotW-1:0] wr_ptr_expected;
    logic [SlotW-1:0] rsp_ptr_expected;
    logic [SlotW-1:0] pin_ptr_expected;
    logic [SlotW:0] done_offset;

    assign wr_ptr = dut.queue_q.wr_ptr;
    assign rsp_ptr = dut.queue_q.rsp_ptr;
    assign pin_ptr = dut.queue_q.pin_ptr;
    assign free_ptr = dut.queue_q.free_ptr;
    assign count = dut.queue_q.count;
    assign n_rsp = dut.queue_q.n_rsp;
    assign n_pin = dut.queue_q.n_pin;
    assign wr_ptr_expected = SlotW'((CountW'(free_ptr) + CountW'(count)) % CountW'(Depth));
    assign rsp_ptr_expected = SlotW'((CountW'(free_ptr) + CountW'(n_rsp)) % CountW'(Depth));
    assign pin_ptr_expected = SlotW'((CountW'(free_ptr) + CountW'(n_pin)) % CountW'(Depth));
    // Position of a reported slot in the queue, from its oldest slot.
    assign done_offset = ((SlotW + 1)'(seq_done_slot) + (SlotW + 1)'(Depth) -
                          (SlotW + 1)'(free_ptr)) % (SlotW + 1)'(Depth);

    // Environment: the sequencer pops only a valid head.
    always_comb begin
      assume (!pop || head_valid);
    end

    always_comb begin
      if (rst_ni && !start_q) begin
        p_ack_err_exclusive : assert (!(mem_ack && mem_err));
        p_no_response_without_request : assert (!bus_response || (outstanding_q != '0));
        p_outstanding_bounded : assert (outstanding_q <= CountW'(Depth));
        p_stall_while_full : assert (mem_stall == (count == LevelW'(Depth)));
        p_response_in_order :
        assert (!tracked_answer || (expect_known_q && (mem_err == expect_err_q) &&
                                    (!tracked_read_q || mem_err || (mem_dat == expect_data_q))));
        // Answered in the cycle it is due: every earlier response seen and
        // its own result known.
        p_answer_when_due :
        assert (!(tracking_q && (ahead_q == '0) && expect_known_q) || bus_response);
        p_levels_bounded :
        assert ((count <= LevelW'(Depth)) && (n_rsp <= count) && (n_pin <= count));
        p_unanswered_level :
        assert ((CountW'(count) - CountW'(n_rsp) + CountW'(bus_response)) == outstanding_q);
        p_pointers_follow_levels :
        assert ((wr_ptr == wr_ptr_expected) && (rsp_ptr == rsp_ptr_expected) &&
                (pin_ptr == pin_ptr_expected) && (32'(free_ptr) < Depth));
        p_head_in_order :
        assert (!head_valid || (head_slot == ((n_pin < count) ? pin_ptr : wr_ptr)));
        p_done_slot_live :
        assert (!seq_done || ((done_offset >= (SlotW + 1)'(n_rsp)) &&
                              (done_offset < (SlotW + 1)'(n_pin))));
      end
    end
  end

endmodule
