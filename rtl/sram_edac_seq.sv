// Pin sequencer of sram_edac: runs one SRAM operation at a time (bus read,
// posted write, read-modify-write, scrub read with its write-back, a bus
// read's write-back), decodes and corrects read data, and drives every pin
// from a flop. State machine, operation register and counters are in TMR.
module sram_edac_seq
  import sram_edac_pkg::*;
#(
    parameter  int unsigned ADDR_W   = 19,
    parameter  int unsigned BANKS    = 2,
    localparam int unsigned MemAddrW = ADDR_W + 2
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // The same synchronized reset as a level, for the pins cleared by it at a
    // clock edge (a separate synchronizer: never used as an asynchronous reset)
    input  logic                     pin_rst_ni,
    // Configuration and the diagnostics it arms
    input  timing_t                  regs_seq_timing_i,
    input  ctrl_t                    regs_seq_ctrl_i,
    input  diag_cfg_t                regs_seq_diag_i,
    output logic                     seq_regs_xor_used_o,
    output logic                     seq_regs_ovr_used_o,
    // Request queue head (falls through from the bus when the queue is empty)
    input  logic                     mem_seq_head_valid_i,
    input  req_kind_e                mem_seq_head_kind_i,
    input  logic      [MemAddrW-1:0] mem_seq_head_addr_i,
    input  logic      [   CodeW-1:0] mem_seq_head_cw_i,
    input  logic      [         3:0] mem_seq_head_sel_i,
    input  logic      [   SlotW-1:0] mem_seq_head_slot_i,
    output logic                     seq_mem_pop_o,
    // Result of a bus read or read-modify-write, for the response unit
    output logic                     seq_mem_done_o,
    output logic      [   SlotW-1:0] seq_mem_done_slot_o,
    output logic                     seq_mem_done_err_o,
    output logic      [   DataW-1:0] seq_mem_done_data_o,
    // Scrubber
    input  logic                     scrub_seq_req_i,
    input  logic      [MemAddrW-1:0] scrub_seq_addr_i,
    output logic                     seq_scrub_grant_o,
    // Error log and raw check-bit readback
    output logic                     seq_regs_err_valid_o,
    output err_info_t                seq_regs_err_info_o,
    output logic      [MemAddrW-1:0] seq_regs_err_addr_o,
    output logic                     seq_regs_cb_valid_o,
    output logic      [  CheckW-1:0] seq_regs_cb_raw_o,
    output logic      [  CheckW-1:0] seq_regs_cb_syndrome_o,
    // SRAM pins
    output logic      [  ADDR_W-1:0] sram_addr_o,
    output logic      [   BANKS-1:0] sram_ce_n_o,
    output logic                     sram_oe_n_o,
    output logic                     sram_we_n_o,
    output logic      [   DataW-1:0] sram_dq_o,
    output logic                     sram_dq_oe_o,
    input  logic      [   DataW-1:0] sram_dq_i,
    output logic      [  CheckW-1:0] sram_cb_o,
    output logic                     sram_cb_oe_o,
    input  logic      [  CheckW-1:0] sram_cb_i,
    output logic                     tmr_mismatch_o
);

  localparam int unsigned BankW = 2;
  localparam logic [2:0] QuietMax = 3'd7;

  // ---------------------------------------------------------------------------
  // Control state, held in TMR
  // ---------------------------------------------------------------------------
  typedef struct packed {
    seq_phase_e          phase;
    logic [3:0]          count;        // cycles left in the phase, minus one
    timing_t             timing;       // snapshot taken when the operation starts
    op_kind_e            kind;
    logic                wb_mode;      // running a bus read's write-back
    logic                parked;       // operation register holds an op not yet begun
    logic                write_part;   // write half of a read-modify-write or scrub
    logic [MemAddrW-1:0] addr;
    logic [SlotW-1:0]    slot;
    logic [3:0]          sel;
    logic [BankW-1:0]    last_bank;    // bank of the last strobe
    logic                bank_known;   // a strobe has run since reset
    logic                last_read;    // the last strobe was a read
    logic [2:0]          quiet;        // idle cycles since the last operation
    logic                wb_pending;   // write-back asked for, not yet begun
    logic                scrub_yield;  // the last operation begun was a scrub read
    logic                dec_valid;    // a bus read is decoded this cycle
    logic [MemAddrW-1:0] dec_addr;
    logic [SlotW-1:0]    dec_slot;
  } seq_state_t;

  // A reset may cut a read on any bank: the state left behind is that of a
  // read just ended on an unknown bank, so the first access after reset waits
  // its TA_BANK and the first write its TA_RW, counted from the release (the
  // cut read has no hold; the reset cycles come on top).
  localparam seq_state_t SeqReset = '{
      phase: PH_IDLE,
      count: 4'd0,
      timing: TimingReset,
      kind: OP_READ,
      wb_mode: 1'b0,
      parked: 1'b0,
      write_part: 1'b0,
      addr: '0,
      slot: '0,
      sel: 4'd0,
      last_bank: '0,
      bank_known: 1'b0,
      last_read: 1'b1,
      quiet: 3'd0,
      wb_pending: 1'b0,
      scrub_yield: 1'b0,
      dec_valid: 1'b0,
      dec_addr: '0,
      dec_slot: '0
  };

  seq_state_t seq_state_q;
  seq_state_t seq_state_d;

  iv_tmr_reg #(
      .WIDTH      ($bits(seq_state_t)),
      .RESET_VALUE(SeqReset)
  ) u_state_tmr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (seq_state_d),
      .q_o       (seq_state_q),
      .mismatch_o(tmr_mismatch_o)
  );

  // Data words: the operation's codeword and the write-back codeword carry
  // their own code; the capture flops hold the pads.
  logic [ CodeW-1:0] op_cw_q;
  logic [ CodeW-1:0] op_cw_d;
  logic [ CodeW-1:0] wb_cw_q;
  logic [ CodeW-1:0] wb_cw_d;
  logic [ CodeW-1:0] pad_cw_q;

  // ---------------------------------------------------------------------------
  // Capture and decode
  // ---------------------------------------------------------------------------
  logic              cur_write;
  logic              strobe_last;
  logic              access_end;
  logic              capture;
  logic [ DataW-1:0] dec_data;
  logic [ CodeW-1:0] dec_cw;
  logic [CheckW-1:0] dec_syndrome;
  logic              dec_corr;
  logic              dec_uncorr;

  assign cur_write = seq_state_q.wb_mode || (seq_state_q.kind == OP_WRITE) ||
      (((seq_state_q.kind == OP_RMW) || (seq_state_q.kind == OP_SCRUB)) && seq_state_q.write_part);
  assign strobe_last = (seq_state_q.phase == PH_STROBE) && (seq_state_q.count == '0);
  assign access_end = (strobe_last && (seq_state_q.timing.hold == '0)) ||
      ((seq_state_q.phase == PH_HOLD) && (seq_state_q.count == '0));
  // The pads are captured at the clock edge that ends a read's strobe.
  assign capture = strobe_last && !cur_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_cw_q <= '0;
    end else if (capture) begin
      pad_cw_q <= {sram_cb_i, sram_dq_i};
    end
  end

  sram_edac_dec u_dec (
      .codeword_i     (pad_cw_q),
      .data_o         (dec_data),
      .codeword_o     (dec_cw),
      .syndrome_o     (dec_syndrome),
      .corrected_o    (dec_corr),
      .uncorrectable_o(dec_uncorr)
  );

  // Read-modify-write merge: the selected bytes from the bus, the others from
  // the corrected word, re-encoded.
  logic [DataW-1:0] merge_data;
  logic [CodeW-1:0] merge_cw;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < 4; byte_index++) begin
      merge_data[byte_index*8+:8] = seq_state_q.sel[byte_index] ?
          op_cw_q[byte_index*8+:8] : dec_data[byte_index*8+:8];
    end
  end

  sram_edac_enc u_merge_enc (
      .data_i    (merge_data),
      .codeword_o(merge_cw)
  );

  // Diagnostics on a bus write's codeword: the check-bit override first, then
  // the one-shot XOR mask.
  function automatic logic [CodeW-1:0] diag_apply(logic [CodeW-1:0] cw, diag_cfg_t diag);
    logic [CheckW-1:0] check;
    logic [ DataW-1:0] data;
    check = diag.ovr_arm ? diag.ovr_cb : cw[CodeW-1:DataW];
    data  = cw[DataW-1:0];
    if (diag.xor_arm) begin
      check = check ^ diag.xor_cb;
      data  = data ^ diag.xor_data;
    end
    return {check, data};
  endfunction

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  logic                     read_part_end;
  logic                     merge_cycle;
  logic                     merge_write;
  logic                     op_finish;
  logic                     dec_wb_now;
  logic                     wb_req;
  logic                     preempt;
  logic                     setup_abandoned;
  logic                     decide;
  logic                     enter_strobe;
  logic      [         3:0] elapsed;
  logic      [   BankW-1:0] cur_bank;
  logic                     start_op;
  logic      [   BankW-1:0] start_bank;
  logic                     start_write;
  logic      [         2:0] need_bank;
  logic      [         2:0] need_rw;
  logic      [         3:0] need;
  logic      [         3:0] gap;
  logic                     pop;
  logic                     grant;
  logic                     xor_used;
  logic                     ovr_used;
  logic                     done;
  logic      [   SlotW-1:0] done_slot;
  logic                     done_err;
  logic      [   DataW-1:0] done_data;
  logic                     err_valid;
  err_info_t                err_info;
  logic      [MemAddrW-1:0] err_addr;
  logic                     cb_valid;

  assign cur_bank = seq_state_q.wb_mode ? seq_state_q.dec_addr[MemAddrW-1:ADDR_W] :
      seq_state_q.addr[MemAddrW-1:ADDR_W];
  // The read half of a read-modify-write or scrub ends in the merge cycle.
  assign read_part_end = access_end && !cur_write && !seq_state_q.wb_mode &&
      ((seq_state_q.kind == OP_RMW) || (seq_state_q.kind == OP_SCRUB));
  assign merge_cycle = (seq_state_q.phase == PH_MERGE);
  assign merge_write = merge_cycle &&
      ((seq_state_q.kind == OP_RMW) ? !dec_uncorr : (dec_corr && regs_seq_ctrl_i.wb_en));
  assign op_finish = (access_end && !read_part_end) || (merge_cycle && !merge_write);
  // A bus read's correctable result is written back as the very next pin
  // operation. With HOLD = 0 its decode cycle is the first cycle of the next
  // operation (gap or setup, no strobe yet): that operation is parked.
  assign dec_wb_now = seq_state_q.dec_valid && dec_corr && regs_seq_ctrl_i.wb_en;
  assign wb_req = dec_wb_now || seq_state_q.wb_pending;
  assign preempt = dec_wb_now && ((seq_state_q.phase == PH_GAP) || (seq_state_q.phase == PH_SETUP));
  assign setup_abandoned = preempt && (seq_state_q.phase == PH_SETUP);
  assign decide = (seq_state_q.phase == PH_IDLE) || op_finish || preempt;
  assign enter_strobe = (seq_state_q.phase == PH_SETUP) && (seq_state_q.count == '0) && !preempt;
  // Idle cycles (nothing driven, every chip select high) already spent
  // towards the next operation's turnaround.
  assign elapsed = ((seq_state_q.phase == PH_IDLE) || (seq_state_q.phase == PH_GAP)) ?
      ({1'b0, seq_state_q.quiet} + 4'd1) : 4'd0;

  always_comb begin
    seq_state_d = seq_state_q;
    op_cw_d = op_cw_q;
    wb_cw_d = wb_cw_q;
    pop = 1'b0;
    grant = 1'b0;
    xor_used = 1'b0;
    ovr_used = 1'b0;
    done = 1'b0;
    done_slot = seq_state_q.slot;
    done_err = 1'b0;
    done_data = '0;
    err_valid = 1'b0;
    err_info = '{uncorr: dec_uncorr, src: SRC_BUS_READ, syndrome: dec_syndrome};
    err_addr = seq_state_q.addr;
    cb_valid = 1'b0;
    start_op = 1'b0;
    start_bank = '0;
    start_write = 1'b0;

    if ((seq_state_q.phase == PH_IDLE) || (seq_state_q.phase == PH_GAP)) begin
      seq_state_d.quiet = (seq_state_q.quiet == QuietMax) ? QuietMax : seq_state_q.quiet + 3'd1;
    end else begin
      seq_state_d.quiet = '0;
    end

    // A bus read's decode follows its capture by one cycle.
    seq_state_d.dec_valid = capture && (seq_state_q.kind == OP_READ);
    if (capture && (seq_state_q.kind == OP_READ)) begin
      seq_state_d.dec_addr = seq_state_q.addr;
      seq_state_d.dec_slot = seq_state_q.slot;
    end

    if (enter_strobe) begin
      seq_state_d.last_bank  = cur_bank;
      seq_state_d.bank_known = 1'b1;
      seq_state_d.last_read  = !cur_write;
    end

    // Bus read result: response, log, raw readback, write-back request.
    if (seq_state_q.dec_valid) begin
      done = 1'b1;
      done_slot = seq_state_q.dec_slot;
      done_err = dec_uncorr && regs_seq_ctrl_i.uncorr_err;
      if (done_err) begin
        done_data = '0;
      end else if (dec_uncorr) begin
        done_data = pad_cw_q[DataW-1:0];
      end else begin
        done_data = dec_data;
      end
      err_valid = dec_corr || dec_uncorr;
      err_info.src = SRC_BUS_READ;
      err_addr = seq_state_q.dec_addr;
      cb_valid = 1'b1;
      wb_cw_d = dec_cw;
      if (dec_wb_now && !decide) begin
        seq_state_d.wb_pending = 1'b1;
      end
    end

    unique case (seq_state_q.phase)
      PH_GAP: begin
        if (seq_state_q.count == '0) begin
          seq_state_d.phase = PH_SETUP;
          seq_state_d.count = {1'b0, seq_state_q.timing.setup} - 4'd1;
        end else begin
          seq_state_d.count = seq_state_q.count - 4'd1;
        end
      end
      PH_SETUP: begin
        if (seq_state_q.count == '0) begin
          seq_state_d.phase = PH_STROBE;
          seq_state_d.count = cur_write ? (seq_state_q.timing.wrwidth - 4'd1) :
              seq_state_q.timing.rdwait;
        end else begin
          seq_state_d.count = seq_state_q.count - 4'd1;
        end
      end
      PH_STROBE: begin
        if (seq_state_q.count != '0) begin
          seq_state_d.count = seq_state_q.count - 4'd1;
        end else if (seq_state_q.timing.hold != '0) begin
          seq_state_d.phase = PH_HOLD;
          seq_state_d.count = {1'b0, seq_state_q.timing.hold} - 4'd1;
        end else if (read_part_end) begin
          seq_state_d.phase = PH_MERGE;
        end
      end
      PH_HOLD: begin
        if (seq_state_q.count != '0) begin
          seq_state_d.count = seq_state_q.count - 4'd1;
        end else if (read_part_end) begin
          seq_state_d.phase = PH_MERGE;
        end
      end
      PH_MERGE: begin
        err_valid = dec_corr || dec_uncorr;
        err_info.src = (seq_state_q.kind == OP_RMW) ? SRC_RMW : SRC_SCRUB;
        if (seq_state_q.kind == OP_RMW) begin
          cb_valid = 1'b1;
          // An uncorrectable read ends the read-modify-write: nothing written.
          if (dec_uncorr) begin
            done = 1'b1;
            done_err = 1'b1;
          end
        end
        if (merge_write) begin
          seq_state_d.write_part = 1'b1;
          if (seq_state_q.kind == OP_RMW) begin
            op_cw_d  = diag_apply(merge_cw, regs_seq_diag_i);
            xor_used = regs_seq_diag_i.xor_arm;
            ovr_used = regs_seq_diag_i.ovr_arm;
          end else begin
            op_cw_d = dec_cw;
          end
          start_op = 1'b1;
          start_bank = cur_bank;
          start_write = 1'b1;
        end
      end
      default: begin
      end
    endcase

    // The write half of a read-modify-write answers the bus when it ends.
    if (op_finish && (seq_state_q.kind == OP_RMW) && seq_state_q.write_part &&
        !seq_state_q.wb_mode) begin
      done = 1'b1;
      done_err = 1'b0;
    end

    // Operation boundary: write-back, parked operation, due scrub read, queue.
    if (decide) begin
      seq_state_d.wb_mode = 1'b0;
      seq_state_d.parked = 1'b0;
      seq_state_d.write_part = 1'b0;
      seq_state_d.wb_pending = 1'b0;
      seq_state_d.timing = regs_seq_timing_i;
      if (wb_req) begin
        seq_state_d.wb_mode = 1'b1;
        seq_state_d.parked = preempt;
        start_op = 1'b1;
        start_bank = seq_state_q.dec_addr[MemAddrW-1:ADDR_W];
        start_write = 1'b1;
      end else if (seq_state_q.parked) begin
        start_op = 1'b1;
        start_bank = seq_state_q.addr[MemAddrW-1:ADDR_W];
        start_write = (seq_state_q.kind == OP_WRITE);
      end else if (scrub_seq_req_i && !(seq_state_q.scrub_yield && mem_seq_head_valid_i)) begin
        // A scrub read never follows a scrub read while a bus request waits:
        // at an interval shorter than a scrub operation a read is due at
        // every boundary, and the queue head would never be taken.
        grant = 1'b1;
        seq_state_d.scrub_yield = 1'b1;
        seq_state_d.kind = OP_SCRUB;
        seq_state_d.addr = scrub_seq_addr_i;
        seq_state_d.sel = '0;
        start_op = 1'b1;
        start_bank = scrub_seq_addr_i[MemAddrW-1:ADDR_W];
        start_write = 1'b0;
      end else if (mem_seq_head_valid_i) begin
        pop = 1'b1;
        seq_state_d.scrub_yield = 1'b0;
        seq_state_d.addr = mem_seq_head_addr_i;
        seq_state_d.sel = mem_seq_head_sel_i;
        seq_state_d.slot = mem_seq_head_slot_i;
        start_op = 1'b1;
        start_bank = mem_seq_head_addr_i[MemAddrW-1:ADDR_W];
        unique case (mem_seq_head_kind_i)
          REQ_WRITE: begin
            seq_state_d.kind = OP_WRITE;
            op_cw_d = diag_apply(mem_seq_head_cw_i, regs_seq_diag_i);
            xor_used = regs_seq_diag_i.xor_arm;
            ovr_used = regs_seq_diag_i.ovr_arm;
            start_write = 1'b1;
          end
          REQ_RMW: begin
            seq_state_d.kind = OP_RMW;
            op_cw_d = mem_seq_head_cw_i;
          end
          default: begin
            seq_state_d.kind = OP_READ;
            op_cw_d = mem_seq_head_cw_i;
          end
        endcase
      end else begin
        seq_state_d.phase = PH_IDLE;
        seq_state_d.count = '0;
        seq_state_d.scrub_yield = 1'b0;
      end
    end

    // Turnaround before the new access: TA_BANK on a bank change (from the
    // last strobe, or from a setup abandoned for a write-back, whose chip
    // select was low; with more than one bank, also the first access after
    // reset), TA_RW from a read to a write; both count the idle cycles
    // already spent.
    need_bank = (((BANKS > 1) && !seq_state_q.bank_known) ||
                 (start_bank != seq_state_q.last_bank) ||
                 (setup_abandoned && (start_bank != cur_bank))) ?
        seq_state_d.timing.ta_bank : 3'd0;
    need_rw = (seq_state_q.last_read && start_write) ? seq_state_d.timing.ta_rw : 3'd0;
    need = {1'b0, (need_bank > need_rw) ? need_bank : need_rw};
    gap = (need > elapsed) ? (need - elapsed) : 4'd0;
    if (start_op) begin
      if (gap != '0) begin
        seq_state_d.phase = PH_GAP;
        seq_state_d.count = gap - 4'd1;
      end else begin
        seq_state_d.phase = PH_SETUP;
        seq_state_d.count = {1'b0, seq_state_d.timing.setup} - 4'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_cw_q <= '0;
      wb_cw_q <= '0;
    end else begin
      op_cw_q <= op_cw_d;
      wb_cw_q <= wb_cw_d;
    end
  end

  // Scrub enable is the scrubber's.
  logic unused_ctrl_scrub_en;
  assign unused_ctrl_scrub_en = regs_seq_ctrl_i.scrub_en;

  assign seq_mem_pop_o = pop;
  assign seq_scrub_grant_o = grant;
  assign seq_regs_xor_used_o = xor_used;
  assign seq_regs_ovr_used_o = ovr_used;
  assign seq_mem_done_o = done;
  assign seq_mem_done_slot_o = done_slot;
  assign seq_mem_done_err_o = done_err;
  assign seq_mem_done_data_o = done_data;
  assign seq_regs_err_valid_o = err_valid;
  assign seq_regs_err_info_o = err_info;
  assign seq_regs_err_addr_o = err_addr;
  assign seq_regs_cb_valid_o = cb_valid;
  assign seq_regs_cb_raw_o = pad_cw_q[CodeW-1:DataW];
  assign seq_regs_cb_syndrome_o = dec_syndrome;

  // ---------------------------------------------------------------------------
  // Pins: a registered decode of the next state, so each pin flop shows the
  // phase of its own cycle. Reset ends a write as an operation does: the
  // strobes and output enables are on the asynchronous reset and rise at
  // once; address, chip selects and data are cleared at the next clock edge
  // while reset is held, so they never change in the instant a strobe rises.
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [BANKS-1:0]  ce_n;
    logic [DataW-1:0]  dq;
    logic [CheckW-1:0] cb;
  } pins_held_t;

  typedef struct packed {
    logic oe_n;
    logic we_n;
    logic dq_oe;
    logic cb_oe;
  } pins_strobe_t;

  localparam pins_held_t PinsHeldReset = '{addr: '0, ce_n: '1, dq: '0, cb: '0};

  localparam pins_strobe_t PinsStrobeReset = '{
      oe_n: 1'b1,
      we_n: 1'b1,
      dq_oe: 1'b0,
      cb_oe: 1'b0
  };

  pins_held_t                  pins_held_q;
  pins_held_t                  pins_held_d;
  pins_strobe_t                pins_strobe_q;
  pins_strobe_t                pins_strobe_d;
  logic                        next_write;
  logic         [MemAddrW-1:0] next_addr;
  logic         [   CodeW-1:0] next_cw;

  assign next_write = seq_state_d.wb_mode || (seq_state_d.kind == OP_WRITE) ||
      (((seq_state_d.kind == OP_RMW) || (seq_state_d.kind == OP_SCRUB)) && seq_state_d.write_part);
  assign next_addr = seq_state_d.wb_mode ? seq_state_d.dec_addr : seq_state_d.addr;
  assign next_cw = seq_state_d.wb_mode ? wb_cw_d : op_cw_d;

  always_comb begin
    pins_held_d = PinsHeldReset;
    pins_held_d.addr = pins_held_q.addr;
    pins_strobe_d = PinsStrobeReset;
    if ((seq_state_d.phase == PH_SETUP) || (seq_state_d.phase == PH_STROBE) ||
        (seq_state_d.phase == PH_HOLD) || (seq_state_d.phase == PH_MERGE)) begin
      pins_held_d.addr = next_addr[ADDR_W-1:0];
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        pins_held_d.ce_n[bank] = (next_addr[MemAddrW-1:ADDR_W] != BankW'(bank));
      end
      if (next_write && (seq_state_d.phase != PH_MERGE)) begin
        pins_held_d.dq = next_cw[DataW-1:0];
        pins_held_d.cb = next_cw[CodeW-1:DataW];
        pins_strobe_d.dq_oe = 1'b1;
        pins_strobe_d.cb_oe = 1'b1;
      end
      if (seq_state_d.phase == PH_STROBE) begin
        pins_strobe_d.oe_n = next_write;
        pins_strobe_d.we_n = !next_write;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pins_strobe_q <= PinsStrobeReset;
    end else begin
      pins_strobe_q <= pins_strobe_d;
    end
  end

  // Cleared at a clock edge while reset is held: the strobes are already high.
  always_ff @(posedge clk_i) begin
    if (!pin_rst_ni) begin
      pins_held_q <= PinsHeldReset;
    end else begin
      pins_held_q <= pins_held_d;
    end
  end

  assign sram_addr_o  = pins_held_q.addr;
  assign sram_ce_n_o  = pins_held_q.ce_n;
  assign sram_oe_n_o  = pins_strobe_q.oe_n;
  assign sram_we_n_o  = pins_strobe_q.we_n;
  assign sram_dq_o    = pins_held_q.dq;
  assign sram_dq_oe_o = pins_strobe_q.dq_oe;
  assign sram_cb_o    = pins_held_q.cb;
  assign sram_cb_oe_o = pins_strobe_q.cb_oe;

endmodule
